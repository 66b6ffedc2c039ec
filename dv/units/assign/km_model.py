"""Reference totals of the 2D-mode assignment."""

from itertools import permutations

import numpy as np
from scipy.optimize import linear_sum_assignment

FORBIDDEN = 0xFFFF


def optimal_total(cost, sites, ions, skip_site, skip_ion):
    """Least total cost over every partial matching, from SciPy.

    The problem is extended to (S + N) x (N + S): site i may take its own
    dummy column at SKIP_SITE, ion j its own dummy row at SKIP_ION, and dummy
    rows meet dummy columns at no cost. Forbidden pairs get a cost above any
    feasible total, so the solver never picks one while a dummy is free."""
    size = sites + ions
    if size == 0:
        return 0
    big = (sites + ions + 1) * (2 * 0xFFFF + 1)
    table = np.full((size, size), big, dtype=np.int64)
    block = np.array(cost, dtype=np.int64).reshape(sites, ions)
    table[:sites, :ions] = np.where(block == FORBIDDEN, big, block)
    for i in range(sites):
        table[i, ions + i] = skip_site
    for j in range(ions):
        table[sites + j, j] = skip_ion
    table[sites:, ions:] = 0
    rows, cols = linear_sum_assignment(table)
    total = int(table[rows, cols].sum())
    assert total < big, "extended problem chose a forbidden pair"
    return total


def answer_total(cost, sites, ions, skip_site, skip_ion, match):
    """Total cost of an answer (ion of each site or None), None if it uses a forbidden pair."""
    total = 0
    for i, j in enumerate(match):
        if j is None:
            total += skip_site
        elif cost[i][j] == FORBIDDEN:
            return None
        else:
            total += cost[i][j]
    used = sum(1 for j in match if j is not None)
    return total + (ions - used) * skip_ion


def brute_total(cost, sites, ions, skip_site, skip_ion):
    """Least total by trying every assignment of ions (or none) to sites, for small sizes."""
    best = None
    choices = list(range(ions)) + [None] * sites
    seen = set()
    for perm in permutations(choices, sites):
        if perm in seen:
            continue
        seen.add(perm)
        total = answer_total(cost, sites, ions, skip_site, skip_ion, list(perm))
        if total is not None and (best is None or total < best):
            best = total
    return best if sites else ions * skip_ion


def square_entries(cost, sites, ions, skip_site, skip_ion):
    """Entries a(i, j) of the square problem and its threshold T."""
    size = max(sites, ions)
    limit = skip_site + skip_ion
    table = [[0] * size for _ in range(size)]
    for i in range(size):
        for j in range(size):
            if i < sites and j < ions:
                c = cost[i][j]
                table[i][j] = limit if c == FORBIDDEN or c >= limit else c
            elif i < sites:
                table[i][j] = skip_site
            else:
                table[i][j] = skip_ion
    return table, limit


def procedure_answer(cost, sites, ions, skip_site, skip_ion):
    """Answer of the row-insertion shortest augmenting path procedure.

    Returns the ion of each site (None when unmatched) and the number of row
    scans. Follows the tie rule of the procedure: least distance, then an
    empty column, then the lowest column."""
    table, limit = square_entries(cost, sites, ions, skip_site, skip_ion)
    size = len(table)
    dist_max = (1 << 18) - 1
    u = [0] * size
    v = [0] * size
    holder = [None] * size
    scans = 0
    for r in range(size):
        used = []
        dist = [0] * size
        via = [0] * size

        # Scan the new row, then the rows that hold the nearest columns
        row, d, first = r, 0, True
        while True:
            scans += 1
            for j in range(size):
                if j in used:
                    continue
                t = min(d + table[row][j] - u[row] - v[j], dist_max)
                if first or t < dist[j]:
                    dist[j], via[j] = t, row
            first = False
            free = [j for j in range(size) if j not in used]
            j1 = min(free, key=lambda j: (dist[j], holder[j] is not None, j))
            if holder[j1] is None:
                break
            used.append(j1)
            row, d = holder[j1], dist[j1]

        # Update the potentials, then augment along the path
        best = dist[j1]
        for j in used:
            v[j] -= best - dist[j]
            u[holder[j]] += best - dist[j]
        u[r] += best
        column_of = {holder[j]: j for j in range(size) if holder[j] is not None}
        j = j1
        while True:
            i = via[j]
            holder[j] = i
            if i == r:
                break
            j = column_of[i]

    answer = []
    for i in range(sites):
        j = holder.index(i)
        answer.append(j if j < ions and table[i][j] < limit else None)
    return answer, scans

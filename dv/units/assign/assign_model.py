"""Reference models of the assignment dynamic program."""

from itertools import combinations

FORBIDDEN = 0xFFFF


def dp_reference(cost, sites, ions, skip_site, skip_ion):
    """Return (total, match) where match[i] is the ion of site i or None.

    The order-preserving recurrence, M before A before B on equal values."""
    table = [[0] * (ions + 1) for _ in range(sites + 1)]
    step = [[""] * (ions + 1) for _ in range(sites + 1)]
    for i in range(1, sites + 1):
        table[i][0] = i * skip_site
        step[i][0] = "A"
    for j in range(1, ions + 1):
        table[0][j] = j * skip_ion
        step[0][j] = "B"
    for i in range(1, sites + 1):
        for j in range(1, ions + 1):
            c = cost[i - 1][j - 1]
            best, kind = table[i - 1][j] + skip_site, "A"
            if c != FORBIDDEN and table[i - 1][j - 1] + c <= best:
                best, kind = table[i - 1][j - 1] + c, "M"
            if table[i][j - 1] + skip_ion < best:
                best, kind = table[i][j - 1] + skip_ion, "B"
            table[i][j] = best
            step[i][j] = kind
    match = [None] * sites
    i, j = sites, ions
    while i > 0 and j > 0:
        kind = step[i][j]
        if kind == "M":
            match[i - 1] = j - 1
            i, j = i - 1, j - 1
        elif kind == "A":
            i -= 1
        else:
            j -= 1
    return table[sites][ions], match


def matching_cost(cost, sites, ions, skip_site, skip_ion, match):
    """Total cost of a matching, or None if it uses a forbidden pair."""
    total = 0
    used = 0
    for i, j in enumerate(match):
        if j is None:
            total += skip_site
        elif cost[i][j] == FORBIDDEN:
            return None
        else:
            total += cost[i][j]
            used += 1
    return total + (ions - used) * skip_ion


def brute_force(cost, sites, ions, skip_site, skip_ion):
    """Least total cost over every order-preserving partial matching."""
    best = None
    for k in range(min(sites, ions) + 1):
        for chosen_sites in combinations(range(sites), k):
            for chosen_ions in combinations(range(ions), k):
                match = [None] * sites
                for s, n in zip(chosen_sites, chosen_ions):
                    match[s] = n
                total = matching_cost(cost, sites, ions, skip_site, skip_ion, match)
                if total is not None and (best is None or total < best):
                    best = total
    return best

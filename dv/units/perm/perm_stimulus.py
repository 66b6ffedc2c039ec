"""Site beats from a simulated crystal"""

from perm_brute import Site

SCORE_MAX = 32767


def readout(species, rng, signal=24000, spread=6000, others=8000, count=4):
    """Scores of one measured ion, with its best species and margin."""
    scores = []
    for s in range(count):
        centre = signal if s == species else others
        scores.append(int(max(-32768, min(SCORE_MAX, rng.gauss(centre, spread)))))
    return scored(scores)


def scored(scores):
    """Best species (lowest index on a tie) and margin to the runner-up."""
    best = max(range(len(scores)), key=lambda s: (scores[s], -s))
    runner = max(v for s, v in enumerate(scores) if s != best)
    margin = min(scores[best] - runner, 0x7FFF)
    return tuple(scores), best, margin


class Crystal:
    """True species per site, with edits and coasting, turned into site beats."""

    def __init__(self, rng, species):
        self.rng = rng
        self.species = list(species)
        self.origins = list(range(len(self.species)))
        self.fresh = [1] * len(self.species)
        self.dark = set()

    def settle(self):
        self.origins = list(range(len(self.species)))
        self.fresh = [0] * len(self.species)

    def remove(self, index):
        del self.species[index]
        del self.origins[index]
        del self.fresh[index]
        self.dark = {d - (d > index) for d in self.dark if d != index}

    def insert(self, index, species):
        self.species.insert(index, species)
        self.origins.insert(index, 0)
        self.fresh.insert(index, 1)
        self.dark = {d + (d >= index) for d in self.dark}

    def swap(self, index, other=None):
        other = index + 1 if other is None else other
        self.species[index], self.species[other] = self.species[other], self.species[index]

    def beats(self, present=None, read=readout, **options):
        """Site beats of one frame, then the origins settle for the next."""
        out = []
        for i, species in enumerate(self.species):
            here = i not in self.dark if present is None else present(i)
            beat = Site(site=i, origin=self.origins[i], fresh=self.fresh[i], present=int(here))
            if here:
                beat.scores, beat.species, beat.margin = read(species, self.rng, **options)
            out.append(beat)
        self.settle()
        return out

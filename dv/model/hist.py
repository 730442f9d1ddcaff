"""Cluster-rate and cluster-energy histograms"""

from regs import Counters, HIST_ENERGY, HIST_RATE

HIST_BINS = {"large": 256, "small": 256, "formal": 16}

# Wait states of a histogram read over APB
READ_WAITS = 3


def bins(build):
    return HIST_BINS[build.name]


def is_histogram(build, address):
    if HIST_RATE <= address < HIST_RATE + 4 * build.num_xtals:
        return True
    return HIST_ENERGY <= address < HIST_ENERGY + 4 * bins(build)


def energy_bin(build, energy, shift):
    return min(energy >> shift, bins(build) - 1)


class Histograms:
    """Per-crystal and per-bin counts, each update at its exact cycle"""

    def __init__(self, build):
        self.build = build
        self.counts = Counters()

    def clear(self, cycle):
        self.counts.clear(cycle)

    def add(self, config, clusters, cycle):
        """Count clusters in reads set up after the cycle, and keep them through a clear in it"""
        for cluster in clusters:
            self.counts.add(HIST_RATE + 4 * cluster.crystal, cycle)
            if config["filter_en"] and cluster.crystal != config["filter_crystal"]:
                continue
            self.counts.add(HIST_ENERGY + 4 * energy_bin(self.build, cluster.energy, config["shift"]), cycle)

    def value(self, address, cycle):
        """Count seen by a read whose setup phase is in cycle"""
        value, certain = self.counts.value(address, cycle)
        return value if certain else None

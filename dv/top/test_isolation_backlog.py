import pyuvm

import test_targets_faults


@pyuvm.test()
class SlowNeighbourBacklog(test_targets_faults.SlowNeighbourTiming):
    # responses slow enough that context 7 writes a frame more slowly than its share of groups produces them
    descriptor_delay = 4000
    response_delay = 2000

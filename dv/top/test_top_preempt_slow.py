import pyuvm

import test_top_preempt


@pyuvm.test()
class PreemptFairnessFull(test_top_preempt.PreemptFairness):
    expected_cycles = 668_000

import os
from pathlib import Path

import pyuvm

from before_preempt import BeforePreemptTest

OUTPUT_VARIABLE = "YSR_BEFORE_PREEMPT_OUT"


@pyuvm.test()
class RecordBeforePreempt(BeforePreemptTest):
    # run on the RTL before the extension, whose register map has none of its registers
    expected_cycles = 216_000

    async def scenario(self):
        lines = await self.run_scenario()
        target = os.environ.get(OUTPUT_VARIABLE)
        if not target:
            self.errors.append(f"{OUTPUT_VARIABLE} names no file for the record")
            return
        if not self.errors:
            Path(target).write_text("\n".join(lines) + "\n")

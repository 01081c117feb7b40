from dataclasses import dataclass, field
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import ysr_regmap  # noqa: E402


@dataclass
class Field:
    name: str
    lsb: int
    width: int
    reset: int = 0
    access: str = ""

    @property
    def mask(self):
        return ((1 << self.width) - 1) << self.lsb


@dataclass
class Register:
    name: str
    offset: int
    access: str
    reset: int = 0
    width: int = 32
    cfg: bool = False
    fields: dict = field(default_factory=dict)

    def pack(self, **values):
        word = 0
        for name, value in values.items():
            item = self.fields[name.upper()]
            word |= (value & ((1 << item.width) - 1)) << item.lsb
        return word

    def unpack(self, word):
        return {name: (word >> item.lsb) & ((1 << item.width) - 1) for name, item in self.fields.items()}


@dataclass
class Table:
    name: str
    offset: int
    entries: int
    stride: int


class RegisterMap:
    def __init__(self):
        self.global_base = ysr_regmap.GLOBAL_BASE
        self.globals = self._registers(ysr_regmap.GLOBAL_REGISTERS)
        self.context_base = ysr_regmap.CONTEXT_BASE
        self.context_stride = ysr_regmap.CONTEXT_STRIDE
        self.context_count = ysr_regmap.CONTEXT_COUNT
        self.context = self._registers(ysr_regmap.CONTEXT_REGISTERS)
        self.tables = {name: Table(name, item["offset"], item["entries"], item["stride"])
                       for name, item in ysr_regmap.CONTEXT_TABLES.items()}

    @staticmethod
    def _registers(entries):
        registers = {}
        for name, entry in entries.items():
            fields = {key: Field(key, item["lsb"], item["width"], item.get("reset", 0), item.get("access", ""))
                      for key, item in entry["fields"].items()}
            registers[name] = Register(name, entry["offset"], entry["access"], entry["reset"], 32,
                                       entry.get("cfg", False), fields)
        return registers

    def global_address(self, name):
        return self.global_base + self.globals[name].offset

    def context_address(self, ctx, name):
        return self.context_base + ctx * self.context_stride + self.context[name].offset

    def table_address(self, ctx, name, index, word=0):
        table = self.tables[name]
        if not 0 <= index < table.entries:
            raise IndexError(f"{name} index {index}")
        return self.context_base + ctx * self.context_stride + table.offset + index * table.stride + 4 * word

    def field(self, name, field_name, context=True):
        registers = self.context if context else self.globals
        return registers[name].fields[field_name]


REGMAP = RegisterMap()

RUN_BIT = REGMAP.field("CONTROL_SET", "RUN").mask
WAKE_BIT = REGMAP.field("CONTROL_SET", "WAKE").mask
DEAD_BIT = REGMAP.field("CONTROL_SET", "DEAD").mask
ACTIVE_BIT = REGMAP.field("CONTROL_SET", "ACTIVE").mask
EVENT_FIELD = REGMAP.field("CONTROL_SET", "EVENT")

IRQ_IMAGE_DONE = 1 << 0
IRQ_FRAME_DROPPED = 1 << 1
IRQ_IMAGE_DROPPED = 1 << 2
IRQ_DEAD = 1 << 3
IRQ_FIRING_LOST = 1 << 4
IRQ_PACKET_DISCARDED = 1 << 5
IRQ_RUN_REFUSED = 1 << 6
IRQ_STOPPED = 1 << 7

EVENT_NONE = 0x00
EVENT_DESCRIPTOR_READ = 0x01
EVENT_DATA_READ = 0x02
EVENT_DATA_WRITE = 0x03
EVENT_STATUS_WRITE = 0x04
EVENT_WINDOW = 0x05
EVENT_PROGRAM = 0x06

#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

# payloads that the replay compares only while their valid is high
GUARDS = {
    "s_axil_bresp": "s_axil_bvalid", "s_axil_rdata": "s_axil_rvalid", "s_axil_rresp": "s_axil_rvalid",
    "fire_ctx": "fire_valid", "fire_angle": "fire_valid",
}
for name in ("awid", "awaddr", "awlen", "awsize", "awburst", "awcache", "awprot"):
    GUARDS[f"m_axi_{name}"] = "m_axi_awvalid"
for name in ("wdata", "wstrb", "wlast"):
    GUARDS[f"m_axi_{name}"] = "m_axi_wvalid"
for name in ("arid", "araddr", "arlen", "arsize", "arburst", "arcache", "arprot"):
    GUARDS[f"m_axi_{name}"] = "m_axi_arvalid"


def plant(record, out, field, after):
    lines = record.read_text().splitlines(keepends=True)
    if not lines or not lines[0].startswith("# "):
        raise SystemExit(f"plant: {record} has no field list")
    names = lines[0][2:].split()
    if field not in names or names.index(field) < names.index("|"):
        raise SystemExit(f"plant: {field} is not a recorded output")
    guard = GUARDS.get(field)
    for cycle, line in enumerate(lines[1:]):
        if line.startswith("#"):
            break
        values = line.split()
        if cycle < after or (guard and values[names.index(guard)] != "1"):
            continue
        place = names.index(field)
        digits = values[place]
        values[place] = digits[:-1] + format(int(digits[-1], 16) ^ 1, "x")
        lines[cycle + 1] = " ".join(values) + "\n"
        out.write_text("".join(lines))
        print(f"planted: cycle {cycle} {field} {digits} -> {values[place]}")
        return 0
    raise SystemExit(f"plant: no cycle from {after} on where {field} is compared")


def main():
    parser = argparse.ArgumentParser(description="copy a port record with one recorded output changed")
    parser.add_argument("record", type=Path)
    parser.add_argument("out", type=Path)
    parser.add_argument("--field", default="m_axi_wdata")
    parser.add_argument("--after", type=int, default=0, help="first cycle that may be changed")
    args = parser.parse_args()
    return plant(args.record, args.out, args.field, args.after)


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

RESET_CYCLES = 10
PORT = re.compile(r"\s*(input|output)\s*(?:\[(\d+):0\])?\s*(\S+);")


def read_ports(netlist, top):
    ports = []
    inside = False
    for line in netlist.read_text().splitlines():
        if line.startswith(f"module {top} ") or line.startswith(f"module {top}("):
            inside = True
        elif inside:
            match = PORT.match(line)
            if match:
                ports.append((match.group(1), int(match.group(2) or 0) + 1, match.group(3)))
            elif line.strip().startswith(("wire", "endmodule")) or re.match(r"\s*\w+ \S+ \(", line):
                break
    if not ports:
        raise SystemExit(f"reset probe: no ports of {top} in {netlist}")
    return ports


def write_testbench(top, netlist, out, cycles=2):
    ports = read_ports(netlist, top)
    names = {name for _, _, name in ports}
    if not {"clk", "rst_n"} <= names:
        raise SystemExit(f"reset probe: {top} has no clk and rst_n")
    lines = ["`timescale 1ns / 1ps", "", "module reset_probe_tb;", ""]
    lines += [f"  logic [{width - 1}:0] {name};" for _, width, name in ports]
    lines += ["", f"  {top} u_dut ("]
    lines += [f"      .{name}({name})," for _, _, name in ports]
    lines[-1] = lines[-1].rstrip(",")
    lines += ["  );", "", "  initial begin"]
    lines += [f"    {name} = '0;" for direction, _, name in ports
              if direction == "input" and name not in ("clk", "rst_n")]
    lines += ["    clk = 0;", "    rst_n = 0;", f"    repeat ({RESET_CYCLES}) begin", "      #1 clk = 1;",
              "      #1 clk = 0;", "    end", "    rst_n = 1;", f"    repeat ({cycles}) begin", "      #1 clk = 1;",
              "      #1 clk = 0;", "    end"]
    lines += [f"    $display(\"output {name} %b\", {name});" for direction, _, name in ports if direction == "output"]
    lines += ["    $display(\"probe end\");", "    $finish;", "  end", "", "endmodule"]
    out.write_text("\n".join(lines) + "\n")


def read_allowed(path, top):
    # unit, port with an optional bit range, and the reason; the bits named may stay unknown
    allowed = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split(None, 2)
        match = re.fullmatch(r"(\w+)(?:\[(\d+):(\d+)\])?", fields[1]) if len(fields) == 3 else None
        if not match:
            raise SystemExit(f"{path}:{number}: expected unit, port or port[high:low], and a reason")
        if fields[0] == top:
            bits = set(range(int(match.group(3)), int(match.group(2)) + 1)) if match.group(2) else None
            allowed.setdefault(match.group(1), set())
            allowed[match.group(1)] = None if bits is None or allowed[match.group(1)] is None \
                else allowed[match.group(1)] | bits
    return allowed


def check(top, netlist, log, allowed_file):
    expected = {name for direction, _, name in read_ports(netlist, top) if direction == "output"}
    allowed = read_allowed(allowed_file, top)
    seen = {}
    ended = False
    for line in log.read_text().splitlines():
        match = re.fullmatch(r"output (\S+) ([01xz]+)", line.strip())
        if match:
            value = match.group(2)
            seen[match.group(1)] = {len(value) - 1 - place for place, bit in enumerate(value) if bit in "xz"}
        elif line.strip() == "probe end":
            ended = True
    failures = []
    if not ended:
        failures.append("the simulation did not reach the end of the probe")
    failures += [f"{name}: no value printed" for name in sorted(expected - set(seen))]
    for name, bits in sorted(seen.items()):
        if name in allowed and (allowed[name] is None or bits <= allowed[name]):
            continue
        if bits:
            shown = sorted(bits - (allowed.get(name) or set()), reverse=True)
            failures.append(f"{name}: bits {', '.join(map(str, shown[:8]))}{' ..' if len(shown) > 8 else ''} "
                            f"unknown after reset")
    unknown = sorted(name for name, bits in seen.items() if bits)
    print(f"reset {top}: {len(seen)} outputs, unknown after reset: {', '.join(unknown) or 'none'}")
    for failure in failures:
        print(f"reset {top}: {failure}")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description="reset from an unknown state on a netlist")
    parser.add_argument("step", choices=["testbench", "check"])
    parser.add_argument("top")
    parser.add_argument("netlist", type=Path)
    parser.add_argument("file", type=Path, help="testbench to write, or simulation log to read")
    parser.add_argument("--allowed", type=Path, default=Path(__file__).parent / "reset_data_outputs.txt")
    parser.add_argument("--cycles", type=int, default=2, help="clock cycles after the release of reset")
    args = parser.parse_args()
    if args.step == "testbench":
        write_testbench(args.top, args.netlist, args.file, args.cycles)
        return 0
    return check(args.top, args.netlist, args.file, args.allowed)


if __name__ == "__main__":
    sys.exit(main())

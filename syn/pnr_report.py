#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : sign-off figures of a finished layout
# ============================================================================

import argparse
import fnmatch
import pathlib
import re
import sys

CORNERS = ("WC", "BC")


class MissingSection(Exception):
    pass


def read(path):
    if not path.is_file():
        raise MissingSection(f"{path} not found")
    return path.read_text(errors="replace")


def field(text, label, source):
    match = re.search(rf"^{re.escape(label)}\s+(\S+)\s*$", text, re.MULTILINE)
    if not match:
        raise MissingSection(f"'{label}' not found in {source}")
    try:
        return float(match.group(1))
    except ValueError:
        raise MissingSection(f"'{label}' in {source} is not a number: {match.group(1)}")


def port_bits(netlist, design, source):
    module = re.search(rf"^module\s+{re.escape(design)}\b(.*?)^endmodule", netlist, re.MULTILINE | re.DOTALL)
    if not module:
        raise MissingSection(f"module {design} not found in {source}")
    bits = []
    for direction, msb, lsb, name in re.findall(
            r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+?)\s*;", module.group(1), re.MULTILINE):
        if msb == "":
            bits.append((direction, name))
            continue
        low, high = sorted((int(msb), int(lsb)))
        bits.extend((direction, f"{name}[{index}]") for index in range(low, high + 1))
    if not bits:
        raise MissingSection(f"no port of {design} found in {source}")
    return bits


def sdc_ports(line):
    match = re.search(r"\[get_ports \{([^}]*)\}\]\s*$", line)
    return match.group(1).split() if match else []


# Every port other than a clock needs both a minimum and a maximum delay
def ports_missing_delays(netlist, sdc, design, netlist_path, sdc_path):
    clocks = set()
    delays = {}
    for line in sdc.splitlines():
        if line.startswith("create_clock"):
            clocks.update(sdc_ports(line))
            continue
        command = line.split(" ", 1)[0]
        if command not in ("set_input_delay", "set_output_delay"):
            continue
        direction = "input" if command == "set_input_delay" else "output"
        kinds = [kind for kind in ("min", "max") if f" -{kind} " in f" {line} "] or ["min", "max"]
        for pattern in sdc_ports(line):
            for kind in kinds:
                delays.setdefault((direction, kind), []).append(pattern)
    if not delays:
        raise MissingSection(f"no port delay found in {sdc_path}")

    def covered(direction, kind, name):
        patterns = delays.get((direction, kind), [])
        return any(pattern == name or fnmatch.fnmatchcase(name, pattern) for pattern in patterns)

    missing = []
    for direction, name in port_bits(netlist, design, netlist_path):
        if name in clocks:
            continue
        if not (covered(direction, "min", name) and covered(direction, "max", name)):
            missing.append(name)
    return missing


def main():
    parser = argparse.ArgumentParser(description="Print the sign-off figures of a layout.")
    parser.add_argument("--work", default="build/syn", help="flow work folder")
    parser.add_argument("--design", default="jx_top_reduced", help="design nickname")
    args = parser.parse_args()

    work = pathlib.Path(args.work)
    reports = work / "reports" / "asap7" / args.design / "base"
    logs = work / "logs" / "asap7" / args.design / "base"

    try:
        # Figures written by syn/signoff.tcl after the final report
        signoff_path = reports / "6_jx_signoff.rpt"
        signoff = read(signoff_path)
        error = re.search(r"^error (.*)$", signoff, re.MULTILINE)
        if error:
            raise MissingSection(f"{signoff_path}: {error.group(1)}")
        cells = int(field(signoff, "standard cells", signoff_path))
        macros = int(field(signoff, "macros", signoff_path))
        area = field(signoff, "cell area um2", signoff_path)
        unrouted = int(field(signoff, "unrouted nets", signoff_path))
        slack = {}
        for corner in CORNERS:
            for check in ("setup", "hold"):
                label = f"{corner} {check} worst slack ps"
                slack[(corner, check)] = field(signoff, label, signoff_path)

        # Router violations after the last detailed-routing iteration
        route_path = logs / "5_2_route.log"
        counts = re.findall(r"Number of violations\s*=\s*(\d+)", read(route_path))
        if not counts:
            raise MissingSection(f"no violation count in {route_path}")
        drc = int(counts[-1])

        # Port delays of the final constraints
        results = work / "results" / "asap7" / args.design / "base"
        netlist_path = results / "6_final.v"
        sdc_path = results / "6_final.sdc"
        unit = args.design.rsplit("_", 1)[0]
        missing_delays = ports_missing_delays(read(netlist_path), read(sdc_path), unit, netlist_path, sdc_path)
    except MissingSection as missing:
        print(f"pnr_report: {missing}", file=sys.stderr)
        return 2

    # Figures
    rows = [
        ("standard cells", f"{cells}"),
        ("macros", f"{macros}"),
        ("cell area (um2)", f"{area:.1f}"),
    ]
    for corner in CORNERS:
        rows.append((f"{corner} worst setup slack (ps)", f"{slack[(corner, 'setup')]:.1f}"))
        rows.append((f"{corner} worst hold slack (ps)", f"{slack[(corner, 'hold')]:.1f}"))
    rows.append(("router DRC violations", f"{drc}"))
    rows.append(("unrouted nets", f"{unrouted}"))
    rows.append(("ports without min and max", f"{len(missing_delays)}"))
    for label, value in rows:
        print(f"{label:<28} {value:>12}")

    # Sign-off
    missed = [f"{c} {k} slack" for (c, k), v in slack.items() if v < 0]
    if drc:
        missed.append("router DRC")
    if unrouted:
        missed.append("unrouted nets")
    if missing_delays:
        missed.append("port delays (" + " ".join(missing_delays[:8]) + ")")
    if missed:
        print("missed: " + ", ".join(missed))
        return 1
    print("met: every net routed, no router DRC violation, no negative slack, "
          "min and max delays on every port")
    return 0


if __name__ == "__main__":
    sys.exit(main())

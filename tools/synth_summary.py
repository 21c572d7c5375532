import argparse
import re
import sys
from pathlib import Path


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file() or path.stat().st_size == 0:
        raise ReportError(f"{path.name}: missing or empty")
    return path.read_text()


def figure(text, pattern, name):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        raise ReportError(f"{name}: not found")
    return match.group(1)


def sections(text, name):
    parts = re.split(r"^== (.+)$", text, flags=re.MULTILINE)
    found = {}
    for index in range(1, len(parts), 2):
        found[parts[index].strip()] = parts[index + 1]
    if not found:
        raise ReportError(f"{name}: no sections")
    return found


# UNIT OF AN INSTANCE
def unit_of(instance):
    lane = re.match(r"g_lane\[(\d+)\]\.u_lane/(.*)$", instance)
    if lane:
        rest = lane.group(2)
        bank = re.match(r"g_bank\[(\d+)\]\.u_bank/", rest)
        if bank:
            return f"lane{lane.group(1)}.bank{bank.group(1)}"
        for unit in ("u_rdarb", "u_wrbuf"):
            if rest.startswith(unit + "/"):
                return f"lane{lane.group(1)}.{unit[2:]}"
        # The undo log is not kept, so a kept build joins its names to the lane with a dot
        if re.match(r"u_undo[./]", rest):
            return f"lane{lane.group(1)}.undo"
        return f"lane{lane.group(1)}"
    if instance.startswith("u_chain/"):
        return "chain"
    other = re.match(r"u_([a-z]+)[./]", instance)
    if other:
        return other.group(1)
    if "/" not in instance:
        return "top"
    raise ReportError(f"instance of no known unit: {instance}")


# ONE PATH
def parse_path(text, name, flat):
    endpoint = re.search(r"^Endpoint (\S+), slack (-?[0-9.]+)", text, re.MULTILINE)
    startpoint = re.search(r"^Startpoint (\S+),", text, re.MULTILINE)
    if not endpoint or not startpoint:
        raise ReportError(f"{name}: no path")
    hops = []
    for line in text.splitlines():
        port = re.search(r"\s(\S+) \(port\)", line)
        cell = re.search(r"\s(\S+)/[^/\s]+ -> \S+ \(", line)
        arrival = re.search(r"arrival at (\S+)", line)
        if arrival:
            break
        if port:
            hop = port.group(1)
        elif cell and not (flat and "/" not in cell.group(1)):
            hop = unit_of(cell.group(1))
        else:
            continue
        if not hops or hops[-1] != hop:
            hops.append(hop)
    end = endpoint.group(1)
    if "/" not in end:
        hops.append(end)
    if not hops:
        raise ReportError(f"{name}: path without cells")
    return {
        "start": point(startpoint.group(1)),
        "end": point(end),
        "slack": float(endpoint.group(2)),
        "route": " > ".join(hops),
    }


# Register name without its cell tag and pin, u_chain/head_reg[1] for u_chain/head_reg[1]$_SDFFE_PP0P_/CLK
def point(name):
    return re.sub(r"\$_\w+_(/\w+)?$", "", name)


# Bus of a point, u_chain/head_reg for u_chain/head_reg[1] and g_lane[*].u_lane/.. for every lane
def bus(name):
    return re.sub(r"\[\d+\]", "[*]", point(name))


# Instance of a pin, without escapes
def instance_of(name):
    return name.replace("\\", "").rsplit("/", 1)[0]


def split_paths(text):
    return [part for part in re.split(r"(?=^Endpoint )", text, flags=re.MULTILINE)
            if part.startswith("Endpoint ")]


def path_lines(path):
    return [
        f"  slack {path['slack']:8.1f}  {path['start']}",
        f"                  to {path['end']}",
        f"                  via {path['route']}",
    ]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", type=Path)
    parser.add_argument("--seconds", type=int, required=True)
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--flat", action="store_true")
    args = parser.parse_args()
    folder = args.folder

    log = read(folder / "synth.log")
    constraint_faults = re.findall(r"^\S+: \[SDC-\d+\].*$", log, re.MULTILINE)
    if constraint_faults:
        raise ReportError("constraints not applied: " + constraint_faults[0])
    estimate = re.search(r"\[FLOW-040\] .*the clock of (\d+) ps is (missed by (\d+) ps|met\b[^,;]*)", log)
    if not estimate:
        raise ReportError("synth.log: no timing estimate of the layout")
    read(args.netlist)

    results = read(folder / "results.rpt")
    cells = int(figure(results, r"^cells (\d+)$", "cells"))
    registers = int(figure(results, r"^registers (\d+)$", "registers"))
    area = float(figure(results, r"^area ([0-9.]+)$", "area"))
    worst = float(figure(results, r"^worst slack (-?[0-9.]+)$", "worst slack"))
    total = float(figure(results, r"^total negative slack (-?[0-9.]+)$", "total negative slack"))
    cpu = float(figure(results, r"^cpu ([0-9.]+) s$", "cpu time"))

    failing_ends = re.findall(r"^Endpoint (\S+),", read(folder / "failing.rpt"), re.MULTILINE)
    failing = len(failing_ends)
    if (failing == 0) != (worst >= 0):
        raise ReportError(f"failing.rpt: {failing} endpoints against a worst slack of {worst}")

    worst_paths = [parse_path(part, "worst.rpt", args.flat) for part in split_paths(read(folder / "worst.rpt"))]
    if not worst_paths:
        raise ReportError("worst.rpt: no path")

    # MACROS
    # A build without macros leaves the list empty, but never missing.
    macro_file = folder / "macros.txt"
    if not macro_file.is_file():
        raise ReportError("macros.txt: missing")
    macros = {}
    for line in macro_file.read_text().splitlines():
        words = line.split()
        if len(words) != 2:
            raise ReportError(f"macros.txt: line not understood: {line}")
        macros[words[0]] = words[1]
    macro_cells = {}
    for cell in macros.values():
        macro_cells[cell] = macro_cells.get(cell, 0) + 1
    macro_starts = sum(instance_of(path["start"]) in macros for path in worst_paths)
    macro_ends = sum(instance_of(path["end"]) in macros for path in worst_paths)
    failing_at_macros = sum(instance_of(end) in macros for end in failing_ends)

    families = {}
    for path in worst_paths:
        families.setdefault((bus(path["start"]), bus(path["end"])), path)

    lines = [
        f"cells                  {cells}",
        f"registers              {registers}",
        f"area                   {area:.1f} um2",
        f"worst slack            {worst:.1f} ps",
        f"total negative slack   {total:.1f} ps",
        f"failing endpoints      {failing}",
        f"macros                 {len(macros)}"
        + "".join(f", {count} {cell}" for cell, count in sorted(macro_cells.items())),
        f"macro pins             {macro_starts} starts and {macro_ends} ends of the "
        f"{len(worst_paths)} worst paths, {failing_at_macros} of the failing endpoints",
        f"layout estimate        clock of {estimate.group(1)} ps {estimate.group(2)}",
        f"synthesis cpu          {cpu:.0f} s",
        f"wall time              {args.seconds} s",
        "",
        "WORST ENDPOINTS",
    ]
    for path in worst_paths[:5]:
        lines += path_lines(path)
    lines += ["", f"WORST PATH OF EACH START AND END BUS, AMONG THE {len(worst_paths)} WORST ENDPOINTS"]
    for path in list(families.values())[:10]:
        lines += path_lines(path)

    reports = [("PATH KINDS", "kinds.rpt"), ("PORT PATHS", "ports.rpt")]
    if args.flat:
        lines += ["", "Flat build: logic cells carry no unit name, so a path names only its ports and registers."]
    else:
        lines += ["", "Kept units: nets into the lanes are timed unbuffered here, so compare with a flat build."]
        reports.insert(0, ("UNITS", "units.rpt"))
    for title, report in reports:
        lines += ["", title]
        for name, text in sections(read(folder / report), report).items():
            count = re.search(r"\s(\d+) (cells|registers|macros)$", name)
            if count and count.group(1) == "0":
                lines.append(f"{name}: none")
                continue
            lines.append(name)
            lines += path_lines(parse_path(text, f"{report} {name}", args.flat))

    (folder / "summary.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))


if __name__ == "__main__":
    try:
        main()
    except ReportError as error:
        print(f"synthesis summary: {error}", file=sys.stderr)
        sys.exit(1)

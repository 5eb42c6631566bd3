#!/usr/bin/env python3
"""Unit synthesis with gatesyn and its report check"""

import argparse
import hashlib
import re
import subprocess
import sys
import time
from pathlib import Path

SCRIPT = Path(__file__).resolve().parent / "synth.tcl"

# Failing endpoints that the script lists at most
MAX_ENDPOINTS = 1000000

# Reports that every run must leave, with the lines each must hold
REPORTS = [
    "results.rpt",
    "worst_slack.rpt",
    "area.rpt",
    "cell_usage.rpt",
    "critical_path.rpt",
    "violations.rpt",
    "violation_groups.rpt",
    "group_paths.rpt",
    "estimate.rpt",
]


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path.name}")
    text = path.read_text()
    if not text.strip():
        raise ReportError(f"empty report {path.name}")
    return text


def find(pattern, text, what, flags=0):
    match = re.search(pattern, text, flags)
    if not match:
        raise ReportError(f"no {what} found")
    return match


def parse_results(out_dir):
    text = read(out_dir / "results.rpt")
    figures = {}
    for key, pattern in [
        ("cells", r"^cells (\d+)$"),
        ("registers", r"^registers (\d+)$"),
        ("area", r"^area ([\d.]+)$"),
        ("worst_slack", r"^worst slack (-?[\d.]+)$"),
        ("tns", r"^total negative slack (-?[\d.]+)$"),
        ("cpu", r"^cpu ([\d.]+) s$"),
        ("memory", r"^peak memory (\d+) MB$"),
    ]:
        figures[key] = float(find(pattern, text, f"{key} in results.rpt", re.M).group(1))
    return figures


def parse_checks(out_dir, figures):
    # Cross-check the separate reports against the results
    slack = float(find(r"^worst slack (-?[\d.]+)$", read(out_dir / "worst_slack.rpt"),
                       "worst slack in worst_slack.rpt", re.M).group(1))
    if abs(slack - figures["worst_slack"]) > 0.1:
        raise ReportError(f"worst slack {slack} differs from results {figures['worst_slack']}")
    area = float(find(r"^area ([\d.]+)$", read(out_dir / "area.rpt"), "area in area.rpt",
                      re.M).group(1))
    if abs(area - figures["area"]) > 0.01:
        raise ReportError(f"area {area} differs from results {figures['area']}")
    usage = find(r"^\s*(\d+)\s+([\d.]+) cells$", read(out_dir / "cell_usage.rpt"),
                 "cell total in cell_usage.rpt", re.M)
    if int(usage.group(1)) != figures["cells"]:
        raise ReportError(f"cell usage counts {usage.group(1)} cells, results {figures['cells']}")


def parse_path(text, name):
    path = {}
    path["end"] = find(r"^Endpoint (\S+), slack (-?[\d.]+)", text, f"endpoint in {name}",
                       re.M).group(1)
    path["start"] = find(r"^Startpoint (\S+),", text, f"startpoint in {name}", re.M).group(1)
    path["arrival"] = float(find(r"^\s+(-?[\d.]+)\s+arrival at", text, f"arrival in {name}",
                                 re.M).group(1))
    path["required"] = float(find(r"^\s+(-?[\d.]+)\s+required", text, f"required time in {name}",
                                  re.M).group(1))
    path["slack"] = float(find(r"^\s+(-?[\d.]+)\s+slack \((met|violated)\)", text,
                               f"slack in {name}", re.M).group(1))
    path["cells"] = len(re.findall(r"->\s+\S+\s+\(\S+\)", text))
    return path


def parse_groups(out_dir):
    text = read(out_dir / "violation_groups.rpt")
    lines = text.splitlines()
    if not lines or not lines[0].startswith("endpoints worst_slack"):
        raise ReportError("violation_groups.rpt lacks its head line")
    groups = []
    for line in lines[1:]:
        match = re.match(r"^(\d+) (-?[\d.]+) (\S+) (.+)$", line)
        if not match:
            raise ReportError(f"unparsed line in violation_groups.rpt: {line}")
        groups.append((int(match.group(1)), float(match.group(2)), match.group(4)))
    violations_path = out_dir / "violations.rpt"
    if not violations_path.is_file():
        raise ReportError("missing report violations.rpt")
    violations = len(re.findall(r"^Endpoint ", violations_path.read_text(), re.M))
    if sum(group[0] for group in groups) != violations:
        raise ReportError("violation groups do not add up to the failing endpoints")
    return groups, violations


def parse_rules(out_dir):
    text = read(out_dir / "design_rules.rpt")
    counts = {}
    for rule in ["max_slew", "max_capacitance", "max_fanout"]:
        counts[rule] = int(find(rf"^{rule}: (\d+) nets are over the limit", text,
                                f"{rule} in design_rules.rpt", re.M).group(1))
    return counts


def source_digest(file_list):
    digest = hashlib.sha256()
    for line in Path(file_list).read_text().splitlines():
        line = line.strip()
        if line and not line.startswith(("#", "//")):
            digest.update(Path(line).read_bytes())
    return digest.hexdigest()[:12]


def parse_log(log_text):
    figures = {}
    result = find(r"\[FLOW-040\] .*?the clock of (\d+) ps is (met with (\d+) ps to spare|"
                  r"missed by (\d+) ps)", log_text, "timing estimate (FLOW-040) in the log")
    figures["period"] = int(result.group(1))
    if result.group(3) is not None:
        figures["estimate_slack"] = float(result.group(3))
    else:
        figures["estimate_slack"] = -float(result.group(4))
    figures["out_of_reach"] = "[FLOW-042]" in log_text
    return figures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--files", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--sdc", required=True)
    parser.add_argument("--param", action="append", default=[])
    parser.add_argument("--lib", action="append", default=[], required=True)
    parser.add_argument("--lef", action="append", default=[])
    parser.add_argument("--rc")
    parser.add_argument("--dont-use", action="append", default=[])
    parser.add_argument("--reset")
    parser.add_argument("--memory-bits")
    parser.add_argument("--keep", action="append", default=[])
    parser.add_argument("--threads", default="1")
    parser.add_argument("--stages")
    parser.add_argument("--tool", default="gatesyn")
    args = parser.parse_args()

    out_dir = Path(args.out)
    out_dir.mkdir(parents=True, exist_ok=True)

    # Remove the reports of an earlier run, so that none is taken for this one
    for name in REPORTS + ["design_rules.rpt", "summary.txt", "synth.log", f"{args.top}.v"]:
        (out_dir / name).unlink(missing_ok=True)

    command = [args.tool, str(SCRIPT), "-top", args.top, "-files", args.files,
               "-out", str(out_dir), "-sdc", args.sdc, "-threads", args.threads]
    for param in args.param:
        command += ["-param", param]
    for lib in args.lib:
        command += ["-lib", lib]
    for lef in args.lef:
        command += ["-lef", lef]
    for pattern in args.dont_use:
        command += ["-dont_use", pattern]
    if args.rc:
        command += ["-rc", args.rc]
    if args.reset:
        command += ["-reset", args.reset]
    if args.memory_bits:
        command += ["-memory_bits", args.memory_bits]
    for module in args.keep:
        command += ["-keep", module]
    if args.stages:
        command += ["-stages", args.stages]

    # Run the synthesis
    params = " ".join(args.param) or "defaults"
    print(f"synth: {args.top} ({params}), {args.threads} threads, log in {out_dir}/synth.log",
          flush=True)
    log_path = out_dir / "synth.log"
    digest = source_digest(args.files)
    start = time.monotonic()
    with open(log_path, "w") as log:
        status = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode
    wall = time.monotonic() - start
    log_text = log_path.read_text()
    if status != 0:
        tail = "\n".join(log_text.splitlines()[-15:])
        print(f"{tail}\nsynth: FAILED, {args.tool} exited with {status} after {wall:.0f} s")
        return 1

    # Read the figures
    try:
        figures = parse_results(out_dir)
        parse_checks(out_dir, figures)
        figures.update(parse_log(log_text))
        path = parse_path(read(out_dir / "critical_path.rpt"), "critical_path.rpt")
        groups, violations = parse_groups(out_dir)
        rules = parse_rules(out_dir)
        read(out_dir / "estimate.rpt")
        for name in REPORTS:
            if not (out_dir / name).is_file():
                raise ReportError(f"missing report {name}")
    except ReportError as error:
        print(f"synth: FAILED, {error}")
        return 1
    if abs(path["slack"] - figures["worst_slack"]) > 0.1:
        print(f"synth: FAILED, critical path slack {path['slack']} is not the worst slack")
        return 1
    if (violations > 0) != (figures["worst_slack"] < 0):
        print("synth: FAILED, the failing endpoints do not agree with the worst slack")
        return 1

    # Write the summary
    met = figures["worst_slack"] >= 0 and figures["estimate_slack"] >= 0
    lines = [
        f"unit              {args.top}",
        f"parameters        {params}",
        f"kept modules      {' '.join(args.keep) or 'none, flat'}",
        f"sources sha256    {digest}",
        f"clock period      {figures['period']} ps",
        f"timing            {'met' if met else 'NOT MET'}",
        f"worst slack       {figures['worst_slack']:.1f} ps (timing report, ideal clock)",
        f"estimated slack   {figures['estimate_slack']:.0f} ps (with layout wires, clock tree "
        "and port buffers)",
        f"total neg. slack  {figures['tns']:.1f} ps",
        f"failing endpoints {violations}"
        + (" or more, the report stops there" if violations >= MAX_ENDPOINTS else ""),
        f"critical start    {path['start']}",
        f"critical end      {path['end']}",
        f"critical depth    {path['cells']} cells, arrival {path['arrival']:.1f} ps, "
        f"required {path['required']:.1f} ps",
        f"cells             {figures['cells']:.0f}",
        f"registers         {figures['registers']:.0f}",
        f"area              {figures['area']:.1f} um2",
        f"nets over limits  {rules['max_slew']} slew, {rules['max_capacitance']} capacitance, "
        f"{rules['max_fanout']} fan-out (before layout buffering)",
        f"run time          {wall:.0f} s wall, {figures['cpu']:.0f} s cpu, "
        f"peak memory {figures['memory']:.0f} MB",
    ]
    if figures["out_of_reach"]:
        lines.append("note              the clock was missed by over 15%, so synthesis aimed at a "
                     "longer period and other paths may fail for that")
    if groups:
        lines.append("failing groups    endpoints, worst slack (ps), start -> end")
        for count, worst, key in groups[:20]:
            lines.append(f"  {count:7d} {worst:9.1f}  {key}")
        if len(groups) > 20:
            lines.append(f"  ... {len(groups) - 20} more groups in violation_groups.rpt")
    summary = "\n".join(lines) + "\n"
    (out_dir / "summary.txt").write_text(summary)
    print(summary, end="")
    if not met:
        print(f"synth: setup timing NOT MET at {figures['period']} ps")
        return 1
    print("synth: done")
    return 0


if __name__ == "__main__":
    sys.exit(main())

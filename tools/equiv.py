#!/usr/bin/env python3
"""Equivalence of a block's netlist and its RTL, by gatesyn ref and eqcheck"""

import argparse
import hashlib
import json
import os
import re
import resource
import shutil
import subprocess
import sys
import time
from pathlib import Path

# Findings of gatesyn ref that leave values of the reference open
OPEN_FINDINGS = {"x", "undriven", "full_case", "parallel_case", "z"}

# Exit codes of eqcheck
VERDICTS = {
    0: "equivalent",
    1: "NOT EQUIVALENT",
    2: "no answer",
    3: "netlist refused",
    4: "job, library or reference refused",
    5: "checker could not run",
}


class CheckError(Exception):
    pass


def quote(text):
    return "'" + text.replace("'", "''") + "'"


def yaml_list(items):
    return "[" + ", ".join(quote(item) for item in items) + "]"


def child_peak_mb():
    return resource.getrusage(resource.RUSAGE_CHILDREN).ru_maxrss / 1024


def run(command, log_path, cwd=None):
    start = time.monotonic()
    with open(log_path, "w") as log:
        status = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, cwd=cwd).returncode
    return status, time.monotonic() - start


def tail(path, lines=15):
    return "\n".join(Path(path).read_text(errors="replace").splitlines()[-lines:])


def read_findings(path):
    kinds = {}
    for line in path.read_text().splitlines():
        words = line.split(None, 1)
        if words:
            kinds.setdefault(words[0], []).append(words[1] if len(words) > 1 else "")
    return kinds


def check_ignored(netlist_text, patterns):
    # Refuse an ignored cell that is wired, because only cells with no pins may be dropped
    if not patterns:
        return 0
    names = "|".join(re.escape(pattern).replace(r"\*", r"\w*") for pattern in patterns)
    count = 0
    for match in re.finditer(rf"^\s*((?:{names}))\s+(\S+)\s*\((.*?)\)\s*;", netlist_text,
                             re.M | re.S):
        if match.group(3).strip():
            raise CheckError(f"ignored cell {match.group(2)} ({match.group(1)}) has pins wired")
        count += 1
    return count


KEYWORDS = {"module", "input", "output", "inout", "wire", "reg", "assign", "supply0", "supply1"}


def instance_counts(netlist_text):
    counts = {}
    for cell in re.findall(r"^\s*([A-Za-z_][\w$]*)\s+(?:\\\S+\s|[\w$]+(?:\[\d+\])?)\s*\(",
                           netlist_text, re.M):
        if cell not in KEYWORDS:
            counts[cell] = counts.get(cell, 0) + 1
    return counts


def liberty_cells(paths):
    cells = set()
    for path in paths:
        if path.endswith(".gz"):
            import gzip
            text = gzip.open(path, "rt", errors="replace").read()
        else:
            text = Path(path).read_text(errors="replace")
        cells.update(re.findall(r"^\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)", text, re.M))
    return cells


def netlist_modules(netlist_text):
    return set(re.findall(r"^\s*module\s+\\?([\w$]+)", netlist_text, re.M))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--files", required=True)
    parser.add_argument("--param", action="append", default=[])
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--lib", action="append", default=[], required=True)
    parser.add_argument("--macro-lib", action="append", default=[])
    parser.add_argument("--ignore-cell", action="append", default=[])
    parser.add_argument("--clock", action="append", default=[])
    parser.add_argument("--stages")
    parser.add_argument("--budget", type=int, default=3600)
    parser.add_argument("--memory-budget", type=float)
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--label", default="")
    parser.add_argument("--tool", default="eqcheck")
    parser.add_argument("--ref-tool", default="gatesyn")
    args = parser.parse_args()

    label = args.label or args.top
    netlist = Path(args.netlist)
    clocks = args.clock or ["i_clk"]

    # The checker refuses a path through a link and inputs in its working folder
    work = Path(os.path.realpath(args.work))
    inputs = work / "in"
    if work.exists():
        shutil.rmtree(work)
    inputs.mkdir(parents=True)

    try:
        # Check the inputs
        for tool in (args.tool, args.ref_tool):
            if shutil.which(tool) is None:
                raise CheckError(f"tool not found: {tool}")
        if not netlist.is_file() or netlist.stat().st_size == 0:
            raise CheckError(f"netlist not found or empty: {netlist}")
        for path in args.lib + args.macro_lib + [args.files]:
            if not Path(path).is_file():
                raise CheckError(f"file not found: {path}")
        if args.stages and not Path(args.stages).is_dir():
            raise CheckError(f"stages folder not found: {args.stages}")

        # Copy the netlist and look over its cells
        netlist_text = netlist.read_text(errors="replace")
        digest = hashlib.sha256(netlist_text.encode()).hexdigest()[:12]
        shutil.copyfile(netlist, inputs / "net.v")
        ignored = check_ignored(netlist_text, args.ignore_cell)
        known = liberty_cells(args.lib + args.macro_lib) | netlist_modules(netlist_text)
        patterns = [re.compile(re.escape(p).replace(r"\*", ".*") + "$") for p in args.ignore_cell]
        counts = instance_counts(netlist_text)
        unknown = sorted(cell for cell in set(counts) - known
                         if not any(pattern.match(cell) for pattern in patterns))
        if unknown:
            raise CheckError(f"cells without a library model: {' '.join(unknown[:10])}")
        instances = sum(counts.values())

        # Write the reference
        reference = inputs / "ref.v"
        command = [args.ref_tool, "ref", "--top", args.top, "-o", str(reference),
                   "--findings", str(inputs / "findings.txt"), "--threads", str(args.threads)]
        for param in args.param:
            command += ["-G", param]
        for lib in args.macro_lib:
            command += ["--lib", lib]
        command += ["-f", args.files]
        print(f"equiv: {label}: writing the reference of {args.top}", flush=True)
        status, ref_wall = run(command, work / "ref.log")
        ref_peak = child_peak_mb()
        if status != 0 or not reference.is_file():
            raise CheckError(f"reference not written ({args.ref_tool} exited with {status}):\n"
                             + tail(work / "ref.log"))
        findings = read_findings(inputs / "findings.txt")
        if "stop" in findings:
            raise CheckError("the reference was stopped: " + "; ".join(findings["stop"]))
        open_kinds = sorted(OPEN_FINDINGS & set(findings))
        golden_x = "dont_care" if open_kinds else "free"
        boxes = inputs / "ref.v.boxes"
        if not boxes.is_file():
            raise CheckError("the reference has no box file")

        # Write the job
        stages = []
        if args.stages:
            shutil.copytree(args.stages, inputs / "stages")
            stages = ["in/stages"]
        job = [
            "input_paths:",
            f"  - {yaml_list(['in/ref.v', 'in/ref.v.boxes'])}",
            f"  - {yaml_list(['in/net.v', 'in/ref.v.boxes'])}",
            f"verilog_design1_top: {quote(args.top)}",
            f"verilog_design2_top: {quote(args.top)}",
            f"liberty_files: {yaml_list([os.path.abspath(lib) for lib in args.lib + args.macro_lib])}",
            "mode: replace",
            f"golden_x: {golden_x}",
            "coarse_cells: true",
            f"clock: {yaml_list(clocks)}",
            "report_json: 'report.json'",
            "log_file: 'eqcheck_detail.log'",
            f"budget_wall_s: {args.budget}",
            f"threads: {args.threads}",
        ]
        if args.memory_budget:
            job.append(f"budget_rss_gb: {args.memory_budget:g}")
        if args.ignore_cell:
            job.append(f"ignored_cells: {yaml_list(args.ignore_cell)}")
        if stages:
            job.append(f"hints: {yaml_list(stages)}")
        (work / "job.yaml").write_text("\n".join(job) + "\n")

        # Run the check
        print(f"equiv: {label}: checking {netlist} ({instances} instances, {ignored} ignored), "
              f"budget {args.budget} s", flush=True)
        status, wall = run([args.tool, "--config", "job.yaml"], work / "eqcheck.log", cwd=work)
        peak = child_peak_mb()
        report_path = work / "report.json"
        if not report_path.is_file():
            raise CheckError(f"no report ({args.tool} exited with {status}):\n"
                             + tail(work / "eqcheck.log"))
        try:
            report = json.loads(report_path.read_text())
            verdict = report["verdict"]
            claim = report.get("claim", "")
            golden, candidate = report["designs"][0], report["designs"][1]
            points = golden["compare_points"]
            resources = report["resources"]
            differences = report["comparison"]["differences_found"]
        except (ValueError, KeyError, IndexError, TypeError) as error:
            raise CheckError(f"unparsed report.json: {error}")
        if report.get("exit_code") != status:
            raise CheckError(f"report exit code {report.get('exit_code')} differs from {status}")

        passed = status == 0 and verdict == "EQUIVALENT"
        lines = [
            f"block             {label}",
            f"top               {args.top}",
            f"parameters        {' '.join(args.param) or 'defaults'}",
            f"netlist           {netlist} (sha256 {digest})",
            f"instances         {instances}, of them {ignored} ignored ({' '.join(args.ignore_cell) or 'none'})",
            f"reference x       {'dont_care, findings ' + ' '.join(open_kinds) if open_kinds else 'free, no open values found'}",
            f"hints             {args.stages or 'none'}",
            f"result            {VERDICTS.get(status, f'exit {status}')} ({verdict}, exit {status})",
            f"compare points    {points['common']} common of {points['collected']} in the RTL, "
            f"{points['open']} open, {points['broken']} broken",
            f"differences       {differences}",
            f"reference         {ref_wall:.0f} s wall, peak memory {ref_peak:.0f} MB",
            f"check             {wall:.0f} s wall, {resources.get('cpu_s', 0):.0f} s cpu, "
            f"peak memory {max(peak, resources.get('peak_rss_mb') or 0):.0f} MB, "
            f"budget {args.budget} s",
            f"claim             {claim}",
        ]
        for reason in report.get("reasons", [])[:5]:
            lines.append(f"reason            {reason}")
        summary = "\n".join(lines) + "\n"
        (work / "summary.txt").write_text(summary)
        print(summary, end="")
        if not passed:
            print(f"equiv: {label}: FAILED, {VERDICTS.get(status, f'exit {status}')}; "
                  f"see {work}/eqcheck.log")
            return 1
        print(f"equiv: {label}: passed")
        return 0

    except CheckError as error:
        (work / "summary.txt").write_text(f"block             {label}\nresult            FAILED, {error}\n")
        print(f"equiv: {label}: FAILED, {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Block layout with laypnr under OpenROAD-flow-scripts"""

import argparse
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

PLATFORM = "asap7"
VARIANT = "base"


class CheckError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise CheckError(f"missing report {path.name}")
    text = path.read_text(errors="replace")
    if not text.strip():
        raise CheckError(f"empty report {path.name}")
    return text


def find(pattern, text, what, flags=re.M):
    match = re.search(pattern, text, flags)
    if not match:
        raise CheckError(f"no {what} found")
    return match


def worst_slack(reports, delay, corner):
    # One path of each group, so take the least slack of the report
    name = f"6_worst_{delay}_{corner}.rpt"
    text = read(reports / name)
    slacks = [float(value) for value in
              re.findall(r"^\s*(-?[\d.]+)\s+slack \((?:MET|VIOLATED)\)", text, re.M)]
    if not slacks:
        raise CheckError(f"no slack in {name}")
    return min(slacks)


def route_violations(logs, reports):
    # The router's count at the end of its last pass, checked against its report
    text = read(logs / "5_2_route.log")
    counts = re.findall(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)", text)
    if not counts:
        raise CheckError("no violation count (DRT-0199) in 5_2_route.log")
    count = int(counts[-1])
    drc = reports / "5_route_drc.rpt"
    if drc.is_file():
        listed = len(re.findall(r"^\s*violation type", drc.read_text(errors="replace"), re.M))
        if listed != count:
            raise CheckError(f"5_route_drc.rpt lists {listed} violations, the log {count}")
    elif count:
        raise CheckError("missing report 5_route_drc.rpt")
    return count


def port_bits(netlist, top):
    # Every bit of every port of the top module, with its direction
    text = netlist.read_text(errors="replace")
    start = find(rf"^module {re.escape(top)}\b", text, f"module {top} in the netlist").start()
    end = text.index("endmodule", start)
    bits = {"input": set(), "output": set()}
    for direction, msb, lsb, names in re.findall(
            r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?([^;]+);", text[start:end], re.M):
        for name in names.replace(",", " ").split():
            name = name.lstrip("\\")
            if msb:
                low, high = sorted((int(msb), int(lsb)))
                bits[direction].update(f"{name}[{index}]" for index in range(low, high + 1))
            else:
                bits[direction].add(name)
    if not bits["input"] or not bits["output"]:
        raise CheckError(f"no ports of {top} in the netlist")
    return bits


def delayed_bits(sdc_text, command, ports):
    # The port bits that the SDC gives a min and a max delay
    by_name = {}
    for bit in ports:
        by_name.setdefault(bit.split("[")[0], set()).add(bit)
    found = {"min": set(), "max": set()}
    for line in sdc_text.splitlines():
        words = line.split()
        if not words or words[0] != command:
            continue
        match = re.search(r"\[get_ports\s+(\{[^}]*\}|\S+?)\]", line)
        if not match:
            raise CheckError(f"unparsed line in the layout's SDC: {line}")
        names = match.group(1).strip("{}").replace("\\", "").split()
        sides = [side for side in ("min", "max") if f"-{side}" in words] or ["min", "max"]
        for name in names:
            bits = {name} if name in ports else by_name.get(name, set())
            if not bits and "*" not in name:
                raise CheckError(f"{command} names no port of the netlist: {name}")
            if "*" in name:
                pattern = re.compile(re.escape(name).replace(r"\*", ".*"))
                bits = {bit for bit in ports if pattern.fullmatch(bit) or
                        pattern.fullmatch(bit.split("[")[0])}
            for side in sides:
                found[side].update(bits)
    return found


def check_port_delays(results, netlist, top, clocks):
    sdc_text = read(results / "6_final.sdc")
    bits = port_bits(netlist, top)
    inputs = bits["input"] - set(clocks)
    missing = []
    for command, ports in (("set_input_delay", inputs), ("set_output_delay", bits["output"])):
        found = delayed_bits(sdc_text, command, ports)
        for side in ("min", "max"):
            lacking = sorted(ports - found[side])
            if lacking:
                missing.append(f"{len(lacking)} {command.split('_')[1]} bits without a {side} "
                               f"delay, such as {lacking[0]}")
    return len(inputs), len(bits["output"]), missing


def metric(metrics, *keys):
    for key in keys:
        if key in metrics:
            return metrics[key]
    raise CheckError(f"no {keys[0]} in the final metrics")


def read_time(path):
    text = read(path)
    figures = {}
    for key, pattern in [("user", r"User time \(seconds\): ([\d.]+)"),
                         ("system", r"System time \(seconds\): ([\d.]+)"),
                         ("memory", r"Maximum resident set size \(kbytes\): (\d+)")]:
        figures[key] = float(find(pattern, text, f"{key} time in {path.name}").group(1))
    return figures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--name", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--sdc", required=True)
    parser.add_argument("--config", required=True)
    parser.add_argument("--param", action="append", default=[])
    parser.add_argument("--flow-home", default=os.environ.get("FLOW_HOME", ""))
    parser.add_argument("--router", default="laypnr")
    parser.add_argument("--cores", default="4")
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--corners", default="WC BC")
    parser.add_argument("--clock", action="append", default=["i_clk"])
    args = parser.parse_args()

    out = Path(args.out).resolve()
    flow_dir = out / "flow"
    results = flow_dir / "results" / PLATFORM / args.name / VARIANT
    logs = flow_dir / "logs" / PLATFORM / args.name / VARIANT
    reports = flow_dir / "reports" / PLATFORM / args.name / VARIANT
    netlist = out / "syn" / f"{args.top}.v"
    synth_summary = out / "syn" / "summary.txt"
    summary_path = out / "summary.txt"
    params = " ".join(args.param) or "defaults"
    corners = args.corners.split()

    # Clear the last run, so that none of its files is taken for this one
    for name in ["summary.txt", "final.v", "flow.log", "time.txt"]:
        (out / name).unlink(missing_ok=True)
    shutil.rmtree(flow_dir, ignore_errors=True)

    lines = [f"block             {args.name}", f"module            {args.top}",
             f"parameters        {params}"]
    failures = []

    def finish():
        lines.append(f"result            {'FAILED' if failures else 'passed'}")
        for failure in failures:
            lines.append(f"failure           {failure}")
        summary_path.write_text("\n".join(lines) + "\n")
        print("\n".join(lines))
        print(f"layout: {args.name} {'FAILED' if failures else 'passed'}")
        return 1 if failures else 0

    # Take the synthesized netlist
    if not netlist.is_file() or not synth_summary.is_file():
        failures.append(f"synthesis left no netlist and summary in {out / 'syn'}")
        return finish()
    synth_text = synth_summary.read_text()
    synth = {}
    for key in ("sources sha256", "timing", "worst slack", "estimated slack"):
        match = re.search(rf"^{key}\s+(met|NOT MET|\S+)", synth_text, re.M)
        synth[key] = match.group(1) if match else "not found"
    lines.append(f"sources sha256    {synth['sources sha256']}")
    lines.append(f"synthesis         timing {synth['timing']}, worst slack {synth['worst slack']} ps, "
                 f"estimated slack {synth['estimated slack']} ps")
    results.mkdir(parents=True)
    shutil.copy(netlist, results / "1_2_yosys.v")
    (results / "1_2_yosys.sdc").write_text(f"source {{{Path(args.sdc).resolve()}}}\n")

    # Run the flow to the end
    flow_makefile = Path(args.flow_home) / "Makefile"
    command = [
        "/usr/bin/time", "-v", "-o", str(out / "time.txt"),
        "make", "-f", str(flow_makefile), f"DESIGN_CONFIG={Path(args.config).resolve()}",
        f"WORK_HOME={flow_dir}", f"DESIGN_NAME={args.top}", f"LAYOUT_NAME={args.name}",
        f"SYNTH_NETLIST_FILES={netlist}", f"LAYOUT_SDC={Path(args.sdc).resolve()}",
        f"OPENROAD_EXE={shutil.which(args.router) or args.router}", f"NUM_CORES={args.cores}",
        "-o", str(results / "1_2_yosys.v"), "-o", str(results / "1_2_yosys.sdc"), "finish",
    ]
    print(f"layout: {args.name} ({args.top}, {params}), {args.cores} threads, "
          f"log in {out}/flow.log", flush=True)
    start = time.monotonic()
    with open(out / "flow.log", "w") as log:
        process = subprocess.Popen(command, cwd=out, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            status = process.wait(timeout=args.timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGTERM)
            try:
                process.wait(timeout=60)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
            status = None
    wall = time.monotonic() - start
    if status is None:
        failures.append(f"the flow was stopped after the time-out of {args.timeout} s")
    elif status != 0:
        log_lines = (out / "flow.log").read_text(errors="replace").splitlines()
        errors = [line for line in log_lines if re.match(r"\[ERROR |Error: ", line)]
        print("\n".join(log_lines[-10:]))
        failures.append(f"the flow exited with {status}" + (f" ({errors[0]})" if errors else ""))

    # Read the run's cost
    try:
        cost = read_time(out / "time.txt")
        lines.append(f"run time          {wall:.0f} s wall, {cost['user'] + cost['system']:.0f} s cpu")
        lines.append(f"peak memory       {cost['memory'] / 1024:.0f} MB (largest process)")
    except CheckError as error:
        lines.append(f"run time          {wall:.0f} s wall")
        failures.append(str(error))
    if failures:
        # Give the router's count too, when the flow got past routing
        try:
            lines.append(f"drc violations    {route_violations(logs, reports)}")
        except (CheckError, ValueError, OSError):
            pass
        return finish()

    # Read the figures of the routed block
    checks = [
        ("routed", lambda: read(reports / "6_nets.rpt")),
        ("drc", lambda: route_violations(logs, reports)),
        ("metrics", lambda: json.loads(read(logs / "6_report.json"))),
        ("ports", lambda: check_port_delays(results, results / "6_final.v", args.top, args.clock)),
    ]
    for corner in corners:
        for delay in ("max", "min"):
            checks.append((f"{delay} {corner}",
                           lambda delay=delay, corner=corner: worst_slack(reports, delay, corner)))
    figures = {}
    for key, check in checks:
        try:
            figures[key] = check()
        except (CheckError, ValueError, OSError) as error:
            failures.append(str(error))

    if "routed" in figures:
        try:
            connected = int(find(r"^connected nets (\d+)$", figures["routed"],
                                 "connected nets in 6_nets.rpt").group(1))
            unrouted = int(find(r"^unrouted nets (\d+)$", figures["routed"],
                                "unrouted nets in 6_nets.rpt").group(1))
            lines.append(f"routed nets       {connected - unrouted} of {connected}")
            if unrouted or not connected:
                failures.append(f"{unrouted} of {connected} nets are not routed")
        except CheckError as error:
            failures.append(str(error))
    if "drc" in figures:
        lines.append(f"drc violations    {figures['drc']}")
        if figures["drc"]:
            failures.append(f"{figures['drc']} routing violations are left")
    if "metrics" in figures:
        try:
            cells = metric(figures["metrics"], "finish__design__instance__count__stdcell",
                           "finish__design__instance__count")
            macros = metric(figures["metrics"], "finish__design__instance__count__macros")
            area = metric(figures["metrics"], "finish__design__instance__area")
            die = metric(figures["metrics"], "finish__design__die__area")
            utilization = metric(figures["metrics"], "finish__design__instance__utilization")
            lines.append(f"cells             {cells}")
            lines.append(f"macros            {macros}")
            lines.append(f"area              {area:.1f} um2 of cells and macros, die {die:.1f} um2, "
                         f"utilization {100 * utilization:.1f}%")
        except (CheckError, TypeError, ValueError) as error:
            failures.append(str(error))
    if "ports" in figures:
        inputs, outputs, missing = figures["ports"]
        lines.append(f"port delays       min and max on {inputs} input and {outputs} output bits"
                     if not missing else f"port delays       {'; '.join(missing)}")
        failures.extend(missing)
    for corner in corners:
        for delay, check in (("max", "setup"), ("min", "hold")):
            key = f"{delay} {corner}"
            if key in figures:
                lines.append(f"{check + ' ' + corner:<18}{figures[key]:.1f} ps")
                if figures[key] < 0:
                    failures.append(f"{check} slack {figures[key]:.1f} ps at {corner}")

    # Leave the routed netlist for the checks that follow
    if (results / "6_final.v").is_file():
        shutil.copy(results / "6_final.v", out / "final.v")
    else:
        failures.append("missing netlist 6_final.v")
    return finish()


if __name__ == "__main__":
    sys.exit(main())

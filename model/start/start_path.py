#!/usr/bin/env python3
# Scheduled start path model
import argparse
import random
import sys
import time
from collections import deque

NUM_PORTS = 32
NUM_OUTPUTS = NUM_PORTS + 1
NUM_LANES = 9
NUM_DATA_VLS = 8
START_LAT = 5
XBAR_LAT = 3
STAGE_DEPTH = 64
LINE_LOAD = 400.0 / 460.8
TARGET_MIN = 0.78
FLOW_TOLERANCE = 0.01
RING = 64
NEVER = -1 << 30
BLOCKED = -2


def first_at_or_after(width):
    table = []
    for pointer in range(width):
        row = []
        for mask in range(1 << width):
            found = None
            for turn in range(width):
                bit = (pointer + turn) % width
                if mask >> bit & 1:
                    found = bit
                    break
            row.append(found)
        table.append(row)
    return table


FIRST_VL = first_at_or_after(NUM_DATA_VLS)
FIRST_LANE = first_at_or_after(NUM_LANES)


class Design:
    def __init__(self, loop=2, seen=1, slots=4, stage_depth=STAGE_DEPTH, stall=0.0,
                 ahead="blind", dependents="booking", fresh=False, iterations=2,
                 lanes="oldest", classes=True, tiers=True, window="oldest"):
        self.loop = loop
        self.seen = seen
        self.slots = slots
        self.stage_depth = stage_depth
        self.stall = stall
        self.ahead = ahead
        self.dependents = dependents
        self.fresh = fresh
        self.iterations = iterations
        self.lanes = lanes
        self.classes = classes
        self.tiers = tiers
        self.window = window


class Uniform:
    blocked = frozenset()
    script = None

    def __init__(self, beats, load):
        self.beats = beats
        self.load = load

    def sources(self):
        return list(range(NUM_PORTS))

    def packet(self, rnd, port):
        dest = rnd.randrange(NUM_PORTS - 1)
        return rnd.randrange(NUM_DATA_VLS), dest + 1 if dest >= port else dest, self.beats


class Flows:
    blocked = frozenset()
    script = None

    def __init__(self, flows, beats, load, lane=0):
        self.flows = dict(flows)
        self.beats = beats
        self.load = load
        self.lane = lane

    def sources(self):
        return sorted(self.flows)

    def packet(self, rnd, port):
        return self.lane, self.flows[port], self.beats


class Script:
    """Packets sent in given cycles, with outputs that give no credit on some VLs"""

    load = 1.0
    beats = 1

    def __init__(self, packets, blocked):
        self.packets = {}
        for cycle, port, lane, dest, beats in packets:
            self.packets.setdefault(cycle, []).append((port, lane, dest, beats))
        self.blocked = frozenset(blocked)
        self.script = self.packets

    def sources(self):
        return sorted({port for sent in self.packets.values() for port, _, _, _ in sent})


def iterate(by_output, used_in, used_out, grant_ptr, accept_ptr, class_vl, tier_lane):
    # Grant one input per output, on the output's VL class when one asks on it
    grants = {}
    for out, entries in by_output.items():
        if out in used_out:
            continue
        pointer = grant_ptr[out]
        preferred = class_vl[out]
        best = None
        best_key = 99
        best_class = None
        best_class_key = 99
        for entry in entries:
            inp = entry[0]
            if inp in used_in:
                continue
            key = (inp - pointer) % NUM_PORTS
            if key < best_key:
                best, best_key = entry, key
            if entry[1] == preferred and key < best_class_key:
                best_class, best_class_key = entry, key
        if best_class is not None:
            best = best_class
        if best is not None:
            grants.setdefault(best[0], []).append(best)

    # Accept one grant per input, from the favoured lane's tier when it has one
    matches = []
    for inp, offered in grants.items():
        pointer = accept_ptr[inp]
        favoured = tier_lane[inp]
        best = None
        best_key = 99
        best_tier = None
        best_tier_key = 99
        for entry in offered:
            key = (entry[4] - pointer) % NUM_OUTPUTS
            if key < best_key:
                best, best_key = entry, key
            if entry[1] == favoured and key < best_tier_key:
                best_tier, best_tier_key = entry, key
        if best_tier is not None:
            best = best_tier
        used_in.add(inp)
        used_out.add(best[4])
        matches.append(best)
    return matches


def simulate(design, traffic, cycles, warmup, seed):
    rnd = random.Random(seed)
    loop = design.loop
    seen = design.seen
    resolve = loop - 1 + seen
    slots = design.slots
    depth = design.stage_depth
    stall = design.stall
    ahead_mode = design.ahead
    matched_deps = design.dependents == "matched"
    use_deps = design.dependents != "off"
    distinct = design.lanes == "distinct"
    issue_lat = START_LAT + XBAR_LAT
    total = warmup + cycles

    # Packet fields
    p_in, p_lane, p_dest, p_beats = [], [], [], []
    p_shown, p_commit, p_rank, p_pred, p_broken = [], [], [], [], []
    ranked = 0
    failed_last = design.window == "failed_last"
    blocked = traffic.blocked

    # Inputs and windows
    sources = traffic.sources()
    queue = [[deque() for _ in range(NUM_LANES)] for _ in range(NUM_PORTS)]
    window = [[[] for _ in range(NUM_LANES)] for _ in range(NUM_PORTS)]
    tokens = [0.0] * NUM_PORTS
    for port in sources:
        tokens[port] = rnd.random()
    step = traffic.load / traffic.beats
    cells = [0] * NUM_PORTS
    peak_cells = 0
    refill = set()

    # Allocator state
    in_free = [0] * NUM_PORTS
    out_free = [0] * NUM_OUTPUTS
    grant_ptr = [0] * NUM_OUTPUTS
    accept_ptr = [0] * NUM_PORTS
    lane_ptr = [0] * NUM_PORTS
    vl_ptr = [0] * NUM_OUTPUTS
    class_vl = [None] * NUM_OUTPUTS
    tier_lane = [None] * NUM_PORTS
    requests = []
    rounds = {}
    seen_at = {}

    # Staging and the schedule checks
    writes = [[0] * NUM_OUTPUTS for _ in range(RING)]
    reads = [[0] * NUM_PORTS for _ in range(RING)]
    last_commit = {}
    occupancy = [0] * NUM_OUTPUTS
    stage_used = [0] * NUM_OUTPUTS
    booked = [0] * NUM_OUTPUTS
    carried = [0] * NUM_OUTPUTS

    stats = dict.fromkeys(("requests", "dependent", "masked", "kept_out", "matches",
                           "committed", "drop_input", "drop_output", "drop_pred", "drop_stage",
                           "drop_twice"), 0)

    dependent = 0
    for cycle in range(total):
        measuring = cycle >= warmup

        # Offer paced packets, or the script's packets of this cycle
        offered = []
        if traffic.script is not None:
            offered = traffic.script.get(cycle, [])
        else:
            for port in sources:
                tokens[port] += step
                while tokens[port] >= 1.0:
                    tokens[port] -= 1.0
                    offered.append((port,) + traffic.packet(rnd, port))
        for port, lane, dest, beats in offered:
            p_in.append(port)
            p_lane.append(lane)
            p_dest.append(dest)
            p_beats.append(beats)
            p_shown.append(NEVER)
            p_commit.append(-1)
            p_rank.append(0)
            p_pred.append(-1)
            p_broken.append(False)
            queue[port][lane].append(len(p_in) - 1)
            refill.add((port, lane))
            cells[port] += beats
            if cells[port] > peak_cells:
                peak_cells = cells[port]

        # Free the slots of commits the window sees now
        for pid in seen_at.pop(cycle, ()):
            window[p_in[pid]][p_lane[pid]].remove(pid)
            refill.add((p_in[pid], p_lane[pid]))

        # Collect what this round knows of the rounds ahead of it
        # The plan's round is blind to them except for the keep-out of iteration 1 matches. The
        # ahead modes also book the inputs and outputs of those matches, or of those that pass.
        commit_at = cycle + loop - 1
        kept_out = set()
        held_in = [0] * NUM_PORTS
        held_out = [0] * NUM_OUTPUTS
        for ahead in range(cycle - loop + 1, cycle):
            if ahead not in rounds:
                continue
            ahead_commit = ahead + loop - 1
            for (inp, lane, pid, pred, out) in rounds[ahead][1]:
                kept_out.add(pid)
                if ahead_mode == "blind":
                    continue
                if ahead_mode == "passing" and (in_free[inp] > ahead_commit
                                                or out_free[out] > ahead_commit):
                    continue
                free = ahead_commit + p_beats[pid]
                if free > held_in[inp]:
                    held_in[inp] = free
                if free > held_out[out]:
                    held_out[out] = free

        # Mask this round's requests against the booking it can see
        in_busy = [max(in_free[inp], held_in[inp]) > commit_at for inp in range(NUM_PORTS)]
        out_room = [-1 if max(out_free[out], held_out[out]) > commit_at
                    else depth - stage_used[out] - booked[out] for out in range(NUM_OUTPUTS)]
        chosen = {}
        masked = 0
        for entry in requests:
            inp, lane, pid, pred, out = entry
            if in_busy[inp] or p_beats[pid] > out_room[out] or (out, lane) in blocked:
                masked += 1
                continue
            if kept_out and pid in kept_out:
                stats["kept_out"] += 1
                continue
            if pred >= 0 and p_commit[pred] < 0:
                if cycle + p_beats[pred] > commit_at or (matched_deps and pred not in kept_out):
                    masked += 1
                    continue
            key = inp * NUM_OUTPUTS + out
            other = chosen.get(key)
            if other is None or ((lane - lane_ptr[inp]) % NUM_LANES
                                 < (other[1] - lane_ptr[inp]) % NUM_LANES):
                chosen[key] = entry
        stats["masked"] += masked
        by_output = {}
        class_mask = [0] * NUM_OUTPUTS
        for entry in chosen.values():
            out = entry[4]
            if out in by_output:
                by_output[out].append(entry)
            else:
                by_output[out] = [entry]
            if entry[1] < NUM_DATA_VLS:
                class_mask[out] |= 1 << entry[1]

        # Run iteration 1 of this round
        first = iterate(by_output, set(), set(), grant_ptr, accept_ptr, class_vl, tier_lane)
        rounds[cycle] = (by_output, first)

        # Run iteration 2 of the round that commits now
        commits = []
        if cycle - loop + 1 in rounds:
            old_by_output, old_first = rounds.pop(cycle - loop + 1)
            commits = list(old_first)
            if design.iterations > 1:
                used_in = {entry[0] for entry in old_first}
                used_out = {entry[4] for entry in old_first}
                if design.fresh:
                    old_by_output = {out: [entry for entry in entries
                                           if in_free[entry[0]] <= cycle and out_free[out] <= cycle]
                                     for out, entries in old_by_output.items()}
                commits += iterate(old_by_output, used_in, used_out, grant_ptr, accept_ptr,
                                   class_vl, tier_lane)

        # Commit with exact checks
        for (inp, lane, pid, pred, out) in commits:
            stats["matches"] += 1
            beats = p_beats[pid]
            if p_commit[pid] >= 0:
                stats["drop_twice"] += 1
                continue
            if in_free[inp] > cycle:
                stats["drop_input"] += 1
                continue
            if out_free[out] > cycle:
                stats["drop_output"] += 1
                continue
            if pred >= 0 and not 0 <= p_commit[pred] < cycle:
                stats["drop_pred"] += 1
                continue
            if stage_used[out] + booked[out] + beats > depth:
                stats["drop_stage"] += 1
                continue
            in_free[inp] = cycle + beats
            out_free[out] = cycle + beats
            p_commit[pid] = cycle
            cells[inp] -= beats
            seen_at.setdefault(cycle + seen, []).append(pid)
            for beat in range(beats):
                column = writes[(cycle + issue_lat + beat) % RING]
                row = reads[(cycle + START_LAT + beat) % RING]
                if column[out] or row[inp]:
                    raise AssertionError(f"input {inp} or output {out} booked twice in cycle "
                                         f"{cycle + START_LAT + beat}")
                column[out] = 1
                row[inp] = 1
            flow = (inp, lane, out)
            if last_commit.get(flow, -1) > pid:
                raise AssertionError(f"input {inp} lane {lane} commits to output {out} out of order")
            last_commit[flow] = pid
            booked[out] += beats
            if lane < NUM_DATA_VLS:
                vl_ptr[out] = (lane + 1) % NUM_DATA_VLS
            stats["committed"] += 1

        # Move the pointers on iteration 1 accepts only
        for (inp, lane, pid, pred, out) in first:
            grant_ptr[out] = (inp + 1) % NUM_PORTS
            accept_ptr[inp] = (out + 1) % NUM_OUTPUTS
            lane_ptr[inp] = (lane + 1) % NUM_LANES

        # Write and pop the staging FIFOs
        reads[cycle % RING] = [0] * NUM_PORTS
        slot = writes[cycle % RING]
        for out in range(NUM_OUTPUTS):
            level = occupancy[out]
            if level and (stall == 0.0 or rnd.random() >= stall):
                level -= 1
                if measuring:
                    carried[out] += 1
            if slot[out]:
                level += slot[out]
                booked[out] -= slot[out]
                slot[out] = 0
                if level > depth:
                    raise AssertionError(f"staging FIFO {out} overflows in cycle {cycle}")
            occupancy[out] = level
            stage_used[out] = level

        # Choose next round's VL classes and accept tiers from this round's requests
        for out in range(NUM_OUTPUTS):
            mask = class_mask[out]
            class_vl[out] = FIRST_VL[vl_ptr[out]][mask] if mask and design.classes else None
        lane_mask = [0] * NUM_PORTS
        for entry in requests:
            lane_mask[entry[0]] |= 1 << entry[1]
        for inp in range(NUM_PORTS):
            mask = lane_mask[inp]
            tier_lane[inp] = FIRST_LANE[lane_ptr[inp]][mask] if mask and design.tiers else None

        # Register each lane's request for the next round
        # A presented packet is held until the window can know its outcome, and a dependent waits
        # for the first round that can commit it after its predecessor's beats. A pending packet
        # whose predecessor failed is broken and ends every chain. With failed_last a packet whose
        # presentation failed goes behind every other packet of its lane in the cycle its outcome
        # is known, and a refill goes behind that.
        shown_round = cycle + 1
        known = cycle - resolve
        requests = []
        for inp in sources:
            asked = set()
            lane = -1
            for slots_now in window[inp]:
                lane += 1
                if not slots_now:
                    continue
                bids = []
                before = {}
                for pid in slots_now:
                    if p_shown[pid] == known:
                        for later in slots_now:
                            pred = p_pred[later]
                            if p_shown[later] > known and pred >= 0 and (pred == pid
                                                                         or p_broken[pred]):
                                p_broken[later] = True
                        if failed_last:
                            ranked += 1
                            p_rank[pid] = ranked
                for pid in slots_now:
                    dest = p_dest[pid]
                    prior = before.get(dest, -1)
                    if p_shown[pid] > known:
                        linked = use_deps and prior != BLOCKED and not p_broken[pid]
                        before[dest] = pid if linked else BLOCKED
                        continue
                    before[dest] = BLOCKED
                    if prior == BLOCKED or (prior >= 0 and
                                            shown_round < p_shown[prior] + p_beats[prior]):
                        continue
                    bids.append((pid, prior))
                if failed_last:
                    bids.sort(key=lambda bid: p_rank[bid[0]])
                if not bids:
                    continue
                choice, choice_pred = bids[0]
                if distinct:
                    for pid, prior in bids:
                        if p_dest[pid] not in asked:
                            choice, choice_pred = pid, prior
                            break
                    asked.add(p_dest[choice])
                p_shown[choice] = shown_round
                p_pred[choice] = choice_pred
                p_broken[choice] = False
                requests.append((inp, lane, choice, choice_pred, p_dest[choice]))
                if choice_pred >= 0:
                    dependent += 1
        stats["requests"] += len(requests)

        # Refill free slots in arrival order
        for (inp, lane) in refill:
            waiting = queue[inp][lane]
            slots_now = window[inp][lane]
            while waiting and len(slots_now) < slots:
                ranked += 1
                p_rank[waiting[0]] = ranked
                slots_now.append(waiting.popleft())
        refill.clear()

    stats["dependent"] = dependent
    stats["commit_cycle"] = p_commit
    stats["dest"] = p_dest
    return [carried[out] / cycles for out in range(NUM_PORTS)], peak_cells, stats


def derangement(rnd):
    while True:
        order = list(range(NUM_PORTS))
        rnd.shuffle(order)
        if all(port != dest for port, dest in enumerate(order)):
            return dict(enumerate(order))


LOADS = {"400 Gb/s": LINE_LOAD, "full": 1.0}

PLAN = Design()

# The design as built: the round uses the registered iteration-1 matches of the
# round just ahead, and a dependent waits for its predecessor's match
BUILT = Design(ahead="passing", dependents="matched", window="failed_last")

VARIATIONS = [
    ("plan as written", PLAN, 2, ("400 Gb/s", "full")),
    ("plan, dependents matched", Design(dependents="matched"), 1, ("400 Gb/s",)),
    ("built, distinct outputs", Design(ahead="passing", lanes="distinct", dependents="matched",
                                       window="failed_last"), 2, ("400 Gb/s",)),
    ("built", BUILT, 1, ("400 Gb/s",)),
    ("built, oldest packet first", Design(ahead="passing", dependents="matched"), 2,
     ("400 Gb/s",)),
]


def uniform_cases(args):
    cases = []
    for load_name in LOADS:
        cases.append(("two-cycle loop", "built", BUILT, 2, load_name, args.seeds))
    cases.append(("three-cycle loop", "built", Design(loop=3, ahead="passing",
                                                       dependents="matched",
                                                       window="failed_last"), 2, "400 Gb/s",
                  args.seeds[:2]))
    if not args.no_variations:
        for variant, design, beats, load_names in VARIATIONS:
            for load_name in load_names:
                cases.append(("two-cycle loop", variant, design, beats, load_name, args.seeds[:1]))
    return cases


def run_uniform(args):
    rows = []
    for loop_name, variant, design, beats, load_name, seeds in uniform_cases(args):
        lows, means, peaks = [], [], []
        for seed in seeds:
            started = time.process_time()
            rates, peak, stats = simulate(design, Uniform(beats, LOADS[load_name]), args.cycles,
                                          args.warmup, seed)
            lows.append(min(rates))
            means.append(sum(rates) / len(rates))
            peaks.append(peak)
            print(f"  {loop_name}, {variant}, {beats}-beat packets, {load_name}, seed {seed}: "
                  f"least output {lows[-1]:.3f}, mean {means[-1]:.3f} beat a cycle, "
                  f"peak input queue {peak} cells, {stats['committed']} commits, "
                  f"{stats['matches'] - stats['committed']} matches dropped at commit "
                  f"({time.process_time() - started:.0f} s)", flush=True)
        rows.append((loop_name, variant, beats, load_name, lows, means, max(peaks)))
    return rows


def run_flows(args):
    rows = []
    cases = []
    for beats in (1, 2, 3, 33):
        cases.append((f"one flow, {beats}-beat packets", "built", BUILT,
                      Flows({0: 1}, beats, LINE_LOAD)))
    cases.append(("32 flows in a permutation, 1-beat packets", "built", BUILT,
                  Flows(derangement(random.Random(7)), 1, LINE_LOAD)))
    if not args.no_variations:
        late = Design(seen=2, ahead="passing", dependents="matched", window="failed_last")
        cases.append(("one flow, 1-beat packets, commit seen a cycle later", "built", late,
                      Flows({0: 1}, 1, LINE_LOAD)))
        cases.append(("one flow, 2-beat packets, commit seen a cycle later", "built", late,
                      Flows({0: 1}, 2, LINE_LOAD)))
    for name, variant, design, traffic in cases:
        rates, peak, stats = simulate(design, traffic, args.cycles, args.warmup, args.seeds[0])
        worst = min(rates[dest] for dest in traffic.flows.values()) / traffic.load
        print(f"  {name}, {variant}: carried {worst:.4f} of offered, peak input queue {peak} "
              f"cells", flush=True)
        rows.append((name, variant, design, worst, peak))
    return rows


def blocked_head(beats, blocked_outputs, idle_outputs):
    # Three packets for outputs without credit on lane 2, then twelve for idle outputs
    packets = []
    for index in range(3):
        packets.append((index, 1, 2, blocked_outputs[index % len(blocked_outputs)], beats))
    for index in range(12):
        packets.append((3 + index, 1, 2, idle_outputs[index % len(idle_outputs)], beats))
    return Script(packets, {(out, 2) for out in blocked_outputs})


def run_blocked(args):
    rows = []
    cases = [
        ("three 1-beat packets for output 7", blocked_head(1, [7], [2, 3, 4, 5])),
        ("three 1-beat packets for outputs 5, 6 and 7", blocked_head(1, [5, 6, 7], [0, 2, 3, 4])),
        ("three 2-beat packets for output 7", blocked_head(2, [7], [2, 3, 4, 5])),
    ]
    designs = [("built", BUILT)]
    if not args.no_variations:
        designs.append(("oldest first", Design(ahead="passing", dependents="matched")))
    for name, traffic in cases:
        for variant, design in designs:
            _, _, stats = simulate(design, traffic, 1500, 0, args.seeds[0])
            idle = [cycle for pid, cycle in enumerate(stats["commit_cycle"])
                    if (stats["dest"][pid], 2) not in traffic.blocked]
            sent = sum(1 for cycle in idle if cycle >= 0)
            last = max(idle) if sent == len(idle) else None
            timing = f"the last in cycle {last}" if last is not None else "in 1,500 cycles"
            print(f"  {name}, {variant}: {sent} of {len(idle)} packets for idle outputs "
                  f"committed {timing}", flush=True)
            rows.append((name, variant, design, sent, len(idle), last))
    return rows


def main():
    parser = argparse.ArgumentParser(description="Cycle-level model of scheduled starts")
    parser.add_argument("--cycles", type=int, default=50000, help="measured cycles a run")
    parser.add_argument("--warmup", type=int, default=1000)
    parser.add_argument("--seeds", type=int, nargs="+", default=[1, 2, 3])
    parser.add_argument("--no-variations", action="store_true")
    parser.add_argument("--design", nargs="+", metavar="OPTION=VALUE",
                        help="run only this design on uniform traffic, for example ahead=passing")
    parser.add_argument("--beats", type=int, default=2, help="packet beats with --design")
    args = parser.parse_args()
    missed = []

    # Run one design alone
    if args.design:
        options = {}
        defaults = vars(Design())
        for item in args.design:
            name, value = item.split("=", 1)
            if name not in defaults:
                parser.error(f"unknown design option {name}")
            kind = type(defaults[name])
            options[name] = value in ("1", "true", "yes") if kind is bool else kind(value)
        design = Design(**options)
        print(f"{NUM_PORTS} ports, {args.beats}-beat packets, {' '.join(args.design)}", flush=True)
        for load_name in LOADS:
            for seed in args.seeds:
                rates, peak, stats = simulate(design, Uniform(args.beats, LOADS[load_name]),
                                              args.cycles, args.warmup, seed)
                counts = {name: value for name, value in stats.items() if isinstance(value, int)}
                print(f"  {load_name}, seed {seed}: least output {min(rates):.3f}, mean "
                      f"{sum(rates) / len(rates):.3f} beat a cycle, peak input queue {peak} "
                      f"cells, {counts}", flush=True)
        return 0

    # Run uniform traffic
    print(f"{NUM_PORTS} ports, uniform random outputs on {NUM_DATA_VLS} VLs, "
          f"{args.cycles} cycles measured after {args.warmup}", flush=True)
    print("built: ahead passing and dependents matched", flush=True)
    uniform = run_uniform(args)

    # Run single flows and the permutation
    print("Flows at 400 Gb/s", flush=True)
    flows = run_flows(args)

    # Run a lane whose head packets never get credit
    print("Packets for idle outputs behind packets without credit, one input lane", flush=True)
    blocked = run_blocked(args)

    # Summarize
    print()
    print(f"{'loop':17s} {'variant':52s} {'beats':>5s} {'offered':9s} {'least output':>13s} "
          f"{'mean':>13s} {'peak cells':>10s}")
    for loop_name, variant, beats, load_name, lows, means, peak in uniform:
        print(f"{loop_name:17s} {variant:52s} {beats:5d} {load_name:9s} "
              f"{min(lows):.3f}-{max(lows):.3f} {min(means):.3f}-{max(means):.3f} {peak:10d}")
        if (variant == "built" and loop_name == "two-cycle loop" and beats == 2
                and load_name == "400 Gb/s"):
            if min(lows) < TARGET_MIN:
                missed.append(f"least output {min(lows):.3f} against {TARGET_MIN} at 400 Gb/s")
    print()
    for name, variant, design, worst, peak in flows:
        print(f"{name:55s} {variant:9s} {worst:.4f} of offered")
        if design is BUILT and worst < 1.0 - FLOW_TOLERANCE:
            missed.append(f"{name} carries {worst:.4f} of offered")
    print()
    for name, variant, design, sent, count, last in blocked:
        timing = f"last in cycle {last}" if last is not None else "not all"
        print(f"{name:55s} {variant:13s} {sent:2d} of {count} committed, {timing}")
        if design is BUILT and sent < count:
            missed.append(f"{name}: {count - sent} packets for idle outputs never commit")
    print(f"\nProcessor time {time.process_time():.0f} s")

    # Report the built design's missed targets
    for line in missed:
        print(f"TARGET MISSED: {line}")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())

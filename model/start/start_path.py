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
STARVE_LIMIT = 256
RESERVE_LIMIT = 512
MAX_PKT_CREDITS = 65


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
                 lanes="oldest", classes=True, tiers=True, window="oldest", guard=False,
                 starve_limit=STARVE_LIMIT, reserve_limit=RESERVE_LIMIT, track_dependents=False,
                 pass_limit=8, weight=0):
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
        self.guard = guard
        self.starve_limit = starve_limit
        self.reserve_limit = reserve_limit
        self.track_dependents = track_dependents
        self.pass_limit = pass_limit
        self.weight = weight


class Credit:
    # Partner of every output: a window of credit blocks per VL, blocks that arrive a fixed
    # time after their commit, a drain of some blocks every period, and control beats that
    # return the freed blocks once they pass a threshold or the interval runs out
    def __init__(self, window, drain=None, period=1, threshold=8, interval=256, arrive=13,
                 delay=20, outputs=None):
        self.window = window
        self.drain = drain
        self.period = period
        self.threshold = threshold
        self.interval = interval
        self.arrive = arrive
        self.delay = delay
        self.outputs = outputs


class Buffer:
    # Input buffer credit and the host behind each input, with the default build's cells
    # The hosts keep every lane a few packets deep and start the next lane in turn that has
    # credit. Limits reach them on control beats, 20 cycles after the buffer sends one.
    def __init__(self, reserved=80, shared=100, shared_max=128, threshold=32, interval=256,
                 delay=20, verdict=4, depth=4, burst=16):
        self.reserved = reserved
        self.shared = shared
        self.shared_max = shared_max
        self.threshold = threshold
        self.interval = interval
        self.delay = delay
        self.verdict = verdict
        self.depth = depth
        self.burst = burst


class Hosts:
    def __init__(self, config, rnd, load, beats):
        self.config = config
        self.rnd = rnd
        self.step = load / beats
        self.beats = beats
        self.credits = 2 * beats
        self.queues = [[deque(self.destination(port) for _ in range(config.depth))
                        for _ in range(NUM_DATA_VLS)] for port in range(NUM_PORTS)]
        self.turn = [0] * NUM_PORTS
        self.tokens = [rnd.random() for _ in range(NUM_PORTS)]
        self.busy = [0] * NUM_PORTS
        self.free = [[0] * NUM_DATA_VLS for _ in range(NUM_PORTS)]
        self.held = [[0] * NUM_DATA_VLS for _ in range(NUM_PORTS)]
        self.promised = [[0] * NUM_DATA_VLS for _ in range(NUM_PORTS)]
        self.moved = [[0] * NUM_DATA_VLS for _ in range(NUM_PORTS)]
        self.last_beat = [0] * NUM_PORTS
        self.share_turn = [0] * NUM_PORTS
        self.returns = {}
        self.releases = {}
        self.waits = 0

    def destination(self, port):
        dest = self.rnd.randrange(NUM_PORTS - 1)
        return dest + 1 if dest >= port else dest

    def release(self, cycle, port, vl, cells):
        self.releases.setdefault(cycle, []).append((port, vl, cells))

    def step_cycle(self, cycle, measuring):
        config = self.config
        for (port, vl, cells) in self.releases.pop(cycle, ()):
            self.held[port][vl] -= cells
        for (port, blocks) in self.returns.pop(cycle, ()):
            for vl in range(NUM_DATA_VLS):
                self.free[port][vl] += blocks[vl]

        # Promise reserved cells, then shared cells to one VL a cycle in rotation
        for port in range(NUM_PORTS):
            held = self.held[port]
            promised = self.promised[port]
            moved = self.moved[port]
            shared_used = 0
            for vl in range(NUM_DATA_VLS):
                used = held[vl] + promised[vl]
                if used < config.reserved:
                    promised[vl] += config.reserved - used
                    moved[vl] += config.reserved - used
                    used = config.reserved
                shared_used += used - config.reserved
            room = config.shared - shared_used
            if room > 0:
                for turn in range(NUM_DATA_VLS):
                    vl = (self.share_turn[port] + turn) % NUM_DATA_VLS
                    over = held[vl] + promised[vl] - config.reserved
                    if over < config.shared_max:
                        grant = min(room, self.credits, config.shared_max - over)
                        promised[vl] += grant
                        moved[vl] += grant
                        self.share_turn[port] = (vl + 1) % NUM_DATA_VLS
                        break

            # Send a control beat once a limit has moved past the threshold or the interval ends
            if (max(moved) > config.threshold
                    or (any(moved) and cycle - self.last_beat[port] >= config.interval)):
                self.returns.setdefault(cycle + config.delay, []).append((port, list(moved)))
                self.moved[port] = [0] * NUM_DATA_VLS
                self.last_beat[port] = cycle

        # Start each host's next packet, the first lane in turn with credit for it
        offered = []
        for port in range(NUM_PORTS):
            self.tokens[port] = min(self.tokens[port] + self.step, config.burst)
            if cycle < self.busy[port] or self.tokens[port] < 1.0:
                continue
            free = self.free[port]
            for turn in range(NUM_DATA_VLS):
                vl = (self.turn[port] + turn) % NUM_DATA_VLS
                if free[vl] >= self.credits:
                    break
            else:
                if measuring:
                    self.waits += 1
                continue
            free[vl] -= self.credits
            self.turn[port] = (vl + 1) % NUM_DATA_VLS
            self.tokens[port] -= 1.0
            self.busy[port] = cycle + self.beats
            lane = self.queues[port][vl]
            dest = lane.popleft()
            lane.append(self.destination(port))

            # Admit the packet: its whole charge is held until the verdict, half of it after
            self.promised[port][vl] -= self.credits
            self.held[port][vl] += self.credits
            self.release(cycle + self.beats + config.verdict, port, vl,
                         self.credits - (self.credits + 1) // 2)
            offered.append((port, vl, dest, self.beats, self.credits))
        return offered


class Partners:
    def __init__(self, credit):
        self.config = credit
        self.count = [[credit.window] * NUM_DATA_VLS for _ in range(NUM_OUTPUTS)]
        self.count[NUM_PORTS] = [1 << 30] * NUM_DATA_VLS
        self.arrivals = {}
        self.held = {}
        self.freed = {}
        self.last_beat = {}
        self.returns = {}

    def congested(self, out):
        outputs = self.config.outputs
        return self.config.drain is not None and (outputs is None or out in outputs)

    def charge(self, cycle, out, vl, credits):
        if out == NUM_PORTS:
            return
        self.count[out][vl] -= credits
        if self.count[out][vl] < 0:
            raise AssertionError(f"output {out} VL {vl} charged past its credit")
        self.arrivals.setdefault(cycle + self.config.arrive, []).append((out, vl, credits))

    def step(self, cycle):
        config = self.config
        for (out, vl, credits) in self.arrivals.pop(cycle, ()):
            key = (out, vl)
            self.held[key] = self.held.get(key, 0) + credits
            self.last_beat.setdefault(key, cycle)

        # Free blocks at each partner and send a control beat past the threshold or interval
        for key in list(self.held):
            held = self.held[key]
            if self.congested(key[0]):
                free = min(held, config.drain) if cycle % config.period == 0 else 0
            else:
                free = held
            if free:
                self.held[key] = held - free
                self.freed[key] = self.freed.get(key, 0) + free
            waiting = self.freed.get(key, 0)
            if waiting and (waiting > config.threshold
                            or cycle - self.last_beat[key] >= config.interval):
                self.returns.setdefault(cycle + config.delay, []).append((key, waiting))
                self.freed[key] = 0
                self.last_beat[key] = cycle
            if not self.held[key] and not self.freed.get(key, 0):
                del self.held[key]
                self.freed.pop(key, None)
                self.last_beat.pop(key, None)
        for ((out, vl), blocks) in self.returns.pop(cycle, ()):
            self.count[out][vl] += blocks


class Uniform:
    blocked = frozenset()
    script = None

    def __init__(self, beats, load):
        self.beats = beats
        self.load = load
        self.credits = 2 * beats
        self.extra = {}

    def sources(self):
        return list(range(NUM_PORTS))

    def packet(self, rnd, port):
        dest = rnd.randrange(NUM_PORTS - 1)
        return rnd.randrange(NUM_DATA_VLS), dest + 1 if dest >= port else dest, self.beats


class Flows:
    blocked = frozenset()
    script = None

    def __init__(self, flows, beats, load, lane=0, credits=None, extra=None):
        self.flows = dict(flows)
        self.beats = beats
        self.load = load
        self.lane = lane
        self.credits = 2 * beats if credits is None else credits
        self.extra = extra or {}

    def sources(self):
        return sorted(self.flows)

    def packet(self, rnd, port):
        return self.lane, self.flows[port], self.beats


class Script:
    """Packets sent in given cycles, with outputs that give no credit on some VLs"""

    load = 1.0
    beats = 1
    extra = {}

    def __init__(self, packets, blocked):
        self.packets = {}
        for cycle, port, lane, dest, beats in packets:
            self.packets.setdefault(cycle, []).append((port, lane, dest, beats, 2 * beats))
        self.blocked = frozenset(blocked)
        self.script = self.packets

    def sources(self):
        return sorted({sent[0] for packets in self.packets.values() for sent in packets})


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


def simulate(design, traffic, cycles, warmup, seed, credit=None, buffer=None):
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
    p_in, p_lane, p_dest, p_beats, p_credits = [], [], [], [], []
    p_shown, p_commit, p_rank, p_pred, p_broken = [], [], [], [], []
    ranked = 0
    if design.window not in ("oldest", "failed_last", "urgent", "due_urgent"):
        raise ValueError(f"unknown window choice {design.window}")
    failed_last = design.window == "failed_last"
    urgent = design.window == "urgent"
    due_urgent = design.window == "due_urgent"
    pass_limit = design.pass_limit
    p_passed = []
    p_urgent = []
    most_passed = 0
    pass_bound = {"failed_last": slots - 1, "urgent": pass_limit + slots - 1,
                  "due_urgent": pass_limit + slots - 2}.get(design.window)
    if design.lanes == "distinct":
        pass_bound = None
    blocked = traffic.blocked

    # Inputs and windows
    sources = traffic.sources()
    presenters = sorted(set(sources) | {packet[0] for packets in traffic.extra.values()
                                        for packet in packets})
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

    # Output VL weights: weight left in the pass, whether any is left, and the VLs waiting in
    # each of the last four cycles
    weight = design.weight
    balance = [[0] * NUM_DATA_VLS for _ in range(NUM_PORTS)]
    fresh = [[False] * NUM_DATA_VLS for _ in range(NUM_PORTS)]
    history = [[0] * 4 for _ in range(NUM_PORTS)]
    recent = [0] * NUM_PORTS

    def may_renew(out, vl):
        others = recent[out] & ~(1 << vl)
        return not any(others >> other & 1 and fresh[out][other] for other in range(NUM_DATA_VLS))

    def may_commit(out, vl, ahead_credits=0):
        if fresh[out][vl] and balance[out][vl] > ahead_credits:
            return True
        return may_renew(out, vl)

    # Credit, one starvation tracker per input and one reservation per output and VL
    partners = Partners(credit) if credit else None
    hosts = None
    if buffer:
        hosts = Hosts(buffer, random.Random(seed + 1000), traffic.load, traffic.beats)
    guard = design.guard and partners is not None
    trackers = {}
    track_ptr = [0] * NUM_PORTS
    reserved = {}
    claim_ptr = {}
    watched = {}

    stats = dict.fromkeys(("requests", "dependent", "masked", "kept_out", "matches",
                           "committed", "drop_input", "drop_output", "drop_pred", "drop_stage",
                           "drop_twice", "drop_credit", "drop_weight", "held_weight", "short",
                           "reservations", "expired", "renewals", "waiting_vls"), 0)

    def offer(port, lane, dest, beats, credits):
        p_in.append(port)
        p_lane.append(lane)
        p_dest.append(dest)
        p_beats.append(beats)
        p_credits.append(credits)
        p_shown.append(NEVER)
        p_commit.append(-1)
        p_rank.append(0)
        p_pred.append(-1)
        p_broken.append(False)
        p_passed.append(0)
        p_urgent.append(-1)
        queue[port][lane].append(len(p_in) - 1)
        refill.add((port, lane))
        cells[port] += beats
        return len(p_in) - 1

    dependent = 0
    for cycle in range(total):
        measuring = cycle >= warmup

        # Offer paced packets or the script's packets, and the single packets due now
        if traffic.script is not None:
            offered = traffic.script.get(cycle, [])
        elif hosts:
            offered = hosts.step_cycle(cycle, measuring)
        else:
            offered = []
            for port in sources:
                tokens[port] += step
                while tokens[port] >= 1.0:
                    tokens[port] -= 1.0
                    offered.append((port,) + traffic.packet(rnd, port) + (traffic.credits,))
        for (port, lane, dest, beats, credits) in offered:
            offer(port, lane, dest, beats, credits)
            if cells[port] > peak_cells:
                peak_cells = cells[port]
        for (port, lane, dest, beats, credits) in traffic.extra.get(cycle, ()):
            pid = offer(port, lane, dest, beats, credits)
            watched[pid] = dict(input=port, arrival=cycle, short=None, reserved=None, commit=None)
        if partners:
            partners.step(cycle)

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
        in_flight = {}
        for ahead in range(cycle - loop + 1, cycle):
            if ahead not in rounds:
                continue
            ahead_commit = ahead + loop - 1
            for (inp, lane, pid, pred, out) in rounds[ahead][1]:
                kept_out.add(pid)
                in_flight[(out, lane)] = in_flight.get((out, lane), 0) + p_credits[pid]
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
        shorts = {}
        waiting = [0] * NUM_PORTS
        for entry in requests:
            inp, lane, pid, pred, out = entry

            # Hold back a request short of credit, and start tracking its lane's packet
            # A reserved output takes only its own packet on the reserved VL.
            short = (partners is not None and lane < NUM_DATA_VLS
                     and partners.count[out][lane] < p_credits[pid])
            if short:
                stats["short"] += 1
                if pred < 0 or design.track_dependents:
                    shorts.setdefault(inp, {})[lane] = (pid, out)
                if pid in watched and watched[pid]["short"] is None:
                    watched[pid]["short"] = cycle
            holder = reserved.get((out, lane))
            if guard and holder and holder[2] != pid:
                masked += 1
                continue

            # Count the VL as waiting at its output and hold back what the weights refuse
            # A dependent whose predecessor is neither committed nor matched just ahead can only
            # fail, so it does not count as waiting.
            if weight and lane < NUM_DATA_VLS and out < NUM_PORTS and not short:
                if pred < 0 or p_commit[pred] >= 0 or pred in kept_out:
                    waiting[out] |= 1 << lane
                if not may_commit(out, lane, in_flight.get((out, lane), 0)):
                    stats["held_weight"] += 1
                    masked += 1
                    continue
            if (short or in_busy[inp] or p_beats[pid] > out_room[out]
                    or (out, lane) in blocked):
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

        # Track one short lane per input, the lanes taken in turn
        for inp, lanes in shorts.items():
            if inp in trackers:
                continue
            lane = min(lanes, key=lambda x: (x - track_ptr[inp]) % NUM_DATA_VLS)
            track_ptr[inp] = (lane + 1) % NUM_DATA_VLS
            pid, out = lanes[lane]
            trackers[inp] = [pid, cycle, out, False, lane, NEVER]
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
                if weight:
                    old_by_output = {out: [entry for entry in entries
                                           if entry[1] >= NUM_DATA_VLS or out >= NUM_PORTS
                                           or may_commit(out, entry[1])]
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
            weighted = weight and lane < NUM_DATA_VLS and out < NUM_PORTS
            if weighted and not fresh[out][lane] and not may_renew(out, lane):
                stats["drop_weight"] += 1
                continue
            if partners and lane < NUM_DATA_VLS:
                if partners.count[out][lane] < p_credits[pid]:
                    stats["drop_credit"] += 1
                    continue
                partners.charge(cycle, out, lane, p_credits[pid])
            in_free[inp] = cycle + beats
            out_free[out] = cycle + beats
            p_commit[pid] = cycle
            if hosts and lane < NUM_DATA_VLS:
                hosts.release(cycle + START_LAT + beats, inp, lane, (p_credits[pid] + 1) // 2)
            cells[inp] -= beats
            if pid in watched:
                watched[pid]["commit"] = cycle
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

            # Start a new pass when the VL has no weight left, then charge the packet
            # The debt stops at one largest packet, as in the arbiter.
            if weighted:
                left = balance[out]
                if not fresh[out][lane]:
                    stats["renewals"] += 1
                    for other in range(NUM_DATA_VLS):
                        left[other] = min(left[other] + weight, 2 * weight)
                        fresh[out][other] = left[other] > 0
                fresh[out][lane] = left[lane] > p_credits[pid]
                left[lane] = max(left[lane] - p_credits[pid], -MAX_PKT_CREDITS)
            stats["committed"] += 1

        # Release the trackers of committed packets and of reservations past their limit
        for inp in [inp for inp, track in trackers.items() if p_commit[track[0]] >= 0
                    or track[3] and cycle - track[5] >= design.reserve_limit]:
            pid, start, out, holding, lane, held_from = trackers.pop(inp)
            if holding:
                del reserved[(out, lane)]
                if p_commit[pid] < 0:
                    stats["expired"] += 1

        # Claim reservations: each free output and VL takes one ripe tracker, in turn over the
        # inputs
        if guard:
            claims = {}
            for inp, (pid, start, out, holding, lane, held_from) in trackers.items():
                key = (out, lane)
                if not holding and key not in reserved and cycle - start >= design.starve_limit:
                    claims.setdefault(key, []).append(inp)
            for key, inputs in claims.items():
                inp = min(inputs, key=lambda x: (x - claim_ptr.get(key, 0)) % NUM_PORTS)
                track = trackers[inp]
                track[3] = True
                track[5] = cycle
                reserved[key] = (inp, track[4], track[0])
                claim_ptr[key] = (inp + 1) % NUM_PORTS
                stats["reservations"] += 1
                if track[0] in watched and watched[track[0]]["reserved"] is None:
                    watched[track[0]]["reserved"] = cycle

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

        # Keep the VLs waiting in the last four cycles
        if weight:
            for out in range(NUM_PORTS):
                kept = history[out]
                kept.pop(0)
                kept.append(waiting[out])
                recent[out] = kept[0] | kept[1] | kept[2] | kept[3]
                if measuring:
                    stats["waiting_vls"] += bin(recent[out]).count("1")

        # Choose next round's VL classes and accept tiers from this round's requests
        # With weights the class is the first requested VL in rotation among those whose weight
        # outlasts the match in flight, then those that may start a new pass.
        if weight:
            flying = {}
            for (inp, lane, pid, pred, out) in first:
                flying[(out, lane)] = p_credits[pid]
        for out in range(NUM_OUTPUTS):
            mask = class_mask[out]
            if not mask or not design.classes:
                class_vl[out] = None
            elif weight and out < NUM_PORTS:
                lasting = [fresh[out][vl] and balance[out][vl] > flying.get((out, vl), 0)
                           for vl in range(NUM_DATA_VLS)]
                best = None
                for turn in range(NUM_DATA_VLS):
                    vl = (cycle + 1 + turn) % NUM_DATA_VLS
                    if not mask >> vl & 1:
                        continue
                    if lasting[vl]:
                        tier = 1
                    elif not any(recent[out] >> other & 1 and lasting[other]
                                 for other in range(NUM_DATA_VLS) if other != vl):
                        tier = 2
                    else:
                        tier = 5
                    if best is None or tier < best[0]:
                        best = (tier, vl)
                class_vl[out] = best[1]
            else:
                class_vl[out] = FIRST_VL[vl_ptr[out]][mask]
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
        # is known, and a refill goes behind that. With due_urgent the urgent packets go first in
        # the order in which they became urgent, then the failed packet whose outcome is due, then
        # the oldest.
        shown_round = cycle + 1
        known = cycle - resolve
        requests = []
        for inp in presenters:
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
                elif urgent:
                    bids.sort(key=lambda bid: p_passed[bid[0]] < pass_limit)
                elif due_urgent:
                    bids.sort(key=lambda bid: (0, p_urgent[bid[0]]) if p_urgent[bid[0]] >= 0
                              else (1 if p_shown[bid[0]] == known else 2, 0))
                if not bids:
                    continue
                choice, choice_pred = bids[0]
                if distinct:
                    for pid, prior in bids:
                        if p_dest[pid] not in asked:
                            choice, choice_pred = pid, prior
                            break
                    asked.add(p_dest[choice])

                # Count the cycles each slot that could bid was passed over
                for pid, prior in bids:
                    if pid != choice:
                        p_passed[pid] += 1
                        if p_passed[pid] == pass_limit:
                            p_urgent[pid] = cycle
                        if p_passed[pid] > most_passed:
                            most_passed = p_passed[pid]
                            if pass_bound is not None and most_passed > pass_bound:
                                raise AssertionError(f"input {inp} lane {lane} passes a slot over "
                                                     f"{most_passed} times")
                p_passed[choice] = 0
                p_urgent[choice] = -1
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
    stats["most_passed"] = most_passed
    stats["credit_waits"] = hosts.waits / cycles / NUM_PORTS if hosts else 0.0
    stats["watched"] = [watched[pid] for pid in sorted(watched)]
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
# round just ahead, a dependent waits for its predecessor's match, and a lane presents its
# urgent packets first, then the failed packet whose outcome is due, then the oldest
WINDOW = "due_urgent"
BUILT = Design(ahead="passing", dependents="matched", window=WINDOW, pass_limit=8)
OLDEST = Design(ahead="passing", dependents="matched")
RANK = Design(ahead="passing", dependents="matched", window="failed_last")

# The reset VL tables give each data VL a weight of 4 credits, one 256-byte packet a pass
RESET_WEIGHT = 4
URGENT = Design(ahead="passing", dependents="matched", window="urgent", pass_limit=8)

VARIATIONS = [
    ("plan as written", PLAN, 2, ("400 Gb/s", "full")),
    ("plan, dependents matched", Design(dependents="matched"), 1, ("400 Gb/s",)),
    ("built, distinct outputs", Design(ahead="passing", lanes="distinct", dependents="matched",
                                       window=WINDOW), 2, ("400 Gb/s",)),
    ("built", BUILT, 1, ("400 Gb/s",)),
    ("built, oldest packet first", OLDEST, 2, ("400 Gb/s",)),
    ("built, failed packet last", RANK, 2, ("400 Gb/s",)),
    ("built, oldest urgent slot first, 8 passes", URGENT, 2, ("400 Gb/s",)),
    ("built, VL weights of 4", Design(ahead="passing", dependents="matched",
                                      window=WINDOW, weight=RESET_WEIGHT), 2,
     ("400 Gb/s",)),
    ("built, VL weights of 4, failed packet last", Design(ahead="passing", dependents="matched",
                                                          window="failed_last",
                                                          weight=RESET_WEIGHT), 2,
     ("400 Gb/s",)),
    ("built, VL weights of 4, oldest packet first", Design(ahead="passing", dependents="matched",
                                                           weight=RESET_WEIGHT), 2,
     ("400 Gb/s",)),
]


def uniform_cases(args):
    cases = []
    for load_name in LOADS:
        cases.append(("two-cycle loop", "built", BUILT, 2, load_name, args.seeds))
    cases.append(("three-cycle loop", "built", Design(loop=3, ahead="passing",
                                                       dependents="matched",
                                                       window=WINDOW), 2, "400 Gb/s",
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
        late = Design(seen=2, ahead="passing", dependents="matched", window=WINDOW)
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


BLOCKED_CASES = [
    ("three 1-beat packets for output 7", blocked_head(1, [7], [2, 3, 4, 5])),
    ("three 1-beat packets for outputs 5, 6 and 7", blocked_head(1, [5, 6, 7], [0, 2, 3, 4])),
    ("three 2-beat packets for output 7", blocked_head(2, [7], [2, 3, 4, 5])),
]


def blocked_run(design, traffic, seed):
    _, _, stats = simulate(design, traffic, 1500, 0, seed)
    idle = [cycle for pid, cycle in enumerate(stats["commit_cycle"])
            if (stats["dest"][pid], 2) not in traffic.blocked]
    sent = sum(1 for cycle in idle if cycle >= 0)
    last = max(idle) if sent == len(idle) else None
    return sent, len(idle), last, stats["most_passed"]


def run_blocked(args):
    rows = []
    designs = [("built", BUILT)]
    if not args.no_variations:
        designs += [("oldest first", OLDEST), ("failed last", RANK),
                    ("urgent after 8 passes", URGENT)]
    for name, traffic in BLOCKED_CASES:
        for variant, design in designs:
            sent, count, last, most = blocked_run(design, traffic, args.seeds[0])
            timing = f"the last in cycle {last}" if last is not None else "in 1,500 cycles"
            print(f"  {name}, {variant}: {sent} of {count} packets for idle outputs "
                  f"committed {timing}", flush=True)
            rows.append((name, variant, design, sent, count, last))
    return rows


# Credit: ample partners, and one congested partner that frees 8 blocks every 16 cycles of
# an 80-block window
GUARDED = Design(ahead="passing", dependents="matched", window=WINDOW, guard=True)
AMPLE = Credit(256)
CONGESTED_OUTPUT = 7
CONGESTED = Credit(80, drain=8, period=16, outputs={CONGESTED_OUTPUT})
NARROW = Credit(60, drain=8, period=16, outputs={CONGESTED_OUTPUT})
STARVE_CYCLES = 20000
LARGE_BEATS = 33
LARGE_CREDITS = MAX_PKT_CREDITS


def credit_bound(credit, waiting):
    # Give each packet served so far the partner's time to free and return its whole window,
    # with 64 cycles to spare
    drain = credit.window * credit.period // credit.drain + credit.delay + 64
    return STARVE_LIMIT + (waiting + 1) * drain


def run_credit(args):
    rows = []
    missed = []

    # Uniform traffic with ample credit and the guard on
    lows, means = [], []
    for seed in args.seeds:
        rates, peak, stats = simulate(GUARDED, Uniform(2, LINE_LOAD), args.cycles, args.warmup,
                                      seed, credit=AMPLE)
        lows.append(min(rates))
        means.append(sum(rates) / len(rates))
        print(f"  guard, ample credit, 2-beat packets, 400 Gb/s, seed {seed}: least output "
              f"{lows[-1]:.3f}, mean {means[-1]:.3f} beat a cycle, {stats['short']} requests "
              f"short of credit, {stats['reservations']} reservations", flush=True)
    rows.append(("uniform 256-byte packets, ample credit, guard", f"{min(lows):.3f}-{max(lows):.3f}",
                 f"mean {min(means):.3f}-{max(means):.3f}"))
    if min(lows) < TARGET_MIN:
        missed.append(f"least output {min(lows):.3f} against {TARGET_MIN} with the guard")

    # Small packets from inputs 1 and 2 and large ones at cycle 800 to the congested output
    for large in ((0,), (0, 3, 4)):
        extra = {800: [(port, 0, CONGESTED_OUTPUT, LARGE_BEATS, LARGE_CREDITS) for port in large]}
        for name, design in (("no guard", BUILT), ("guard", GUARDED)):
            traffic = Flows({1: CONGESTED_OUTPUT, 2: CONGESTED_OUTPUT}, 1, 1.0, credits=1,
                            extra=extra)
            rates, peak, stats = simulate(design, traffic, STARVE_CYCLES, 0, args.seeds[0],
                                          credit=CONGESTED)
            waits = []
            for order, packet in enumerate(sorted(stats["watched"],
                                                  key=lambda x: x["commit"] or NEVER)):
                bound = credit_bound(CONGESTED, order)
                if packet["commit"] is None:
                    waits.append("starved")
                    if design is GUARDED:
                        missed.append(f"large packet of input {packet['input']} starves with "
                                      f"the guard")
                    continue
                wait = packet["commit"] - packet["short"]
                waits.append(f"{wait}")
                if design is GUARDED and wait > bound:
                    missed.append(f"large packet of input {packet['input']} waits {wait} "
                                  f"cycles against {bound}")
            case = (f"{len(large)} large, 64-byte flows from 2 inputs, "
                    f"congested output, {name}")
            print(f"  {case}: cycles from the first credit refusal to the commit "
                  f"{', '.join(waits)} over {STARVE_CYCLES} cycles, output "
                  f"{CONGESTED_OUTPUT} {rates[CONGESTED_OUTPUT]:.3f} beat a cycle, "
                  f"{stats['reservations']} reservations", flush=True)
            rows.append((case, ", ".join(waits), f"output {rates[CONGESTED_OUTPUT]:.3f}"))

    # A 2-beat packet and a large one behind it in one block, both short of credit
    extra = {800: [(0, 0, CONGESTED_OUTPUT, 2, 4), (0, 0, CONGESTED_OUTPUT, LARGE_BEATS,
                                                  LARGE_CREDITS)]}
    traffic = Flows({1: CONGESTED_OUTPUT, 2: CONGESTED_OUTPUT}, 1, 1.0, credits=1, extra=extra)
    rates, peak, stats = simulate(GUARDED, traffic, STARVE_CYCLES, 0, args.seeds[0],
                                  credit=CONGESTED)
    commits = [packet["commit"] for packet in stats["watched"]]
    case = "2-beat and large packet of one block, congested output, guard"
    print(f"  {case}: commits at {commits} for arrivals at 800, {stats['reservations']} "
          f"reservations", flush=True)
    if None in commits or commits[1] - 800 > credit_bound(CONGESTED, 0):
        missed.append(f"{case}: commits at {commits}")
    rows.append((case, ", ".join(str(c - 800) if c else "starved" for c in commits),
                 f"output {rates[CONGESTED_OUTPUT]:.3f}"))

    # A large packet that the partner's 60-block window can never cover
    extra = {800: [(0, 0, CONGESTED_OUTPUT, LARGE_BEATS, LARGE_CREDITS)]}
    for name, design in (("no guard", BUILT), ("guard", GUARDED)):
        traffic = Flows({1: CONGESTED_OUTPUT, 2: CONGESTED_OUTPUT}, 1, 1.0, credits=1,
                        extra=extra)
        rates, peak, stats = simulate(design, traffic, STARVE_CYCLES, 0, args.seeds[0],
                                      credit=NARROW)
        case = f"large packet over a 60-block window, {name}"
        print(f"  {case}: output {CONGESTED_OUTPUT} {rates[CONGESTED_OUTPUT]:.3f} beat a cycle, "
              f"{stats['reservations']} reservations, {stats['expired']} expired", flush=True)
        rows.append((case, "never", f"output {rates[CONGESTED_OUTPUT]:.3f}"))
    return rows, missed


def main():
    parser = argparse.ArgumentParser(description="Cycle-level model of scheduled starts")
    parser.add_argument("--cycles", type=int, default=50000, help="measured cycles a run")
    parser.add_argument("--warmup", type=int, default=1000)
    parser.add_argument("--seeds", type=int, nargs="+", default=[1, 2, 3])
    parser.add_argument("--no-variations", action="store_true")
    parser.add_argument("--design", nargs="+", metavar="OPTION=VALUE",
                        help="run only this design on uniform traffic, for example ahead=passing")
    parser.add_argument("--beats", type=int, default=2, help="packet beats with --design")
    parser.add_argument("--loads", nargs="+", choices=list(LOADS), default=list(LOADS),
                        help="offered loads with --design")
    parser.add_argument("--buffer", action="store_true",
                        help="give each input a finite buffer whose host waits for its credit, "
                             "with --design")
    parser.add_argument("--blocked", action="store_true",
                        help="also run the blocked lane cases with --design")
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
        print(f"{NUM_PORTS} ports, {args.beats}-beat packets, {' '.join(args.design)}"
              f"{', finite input buffers' if args.buffer else ''}", flush=True)
        for load_name in args.loads:
            for seed in args.seeds:
                rates, peak, stats = simulate(design, Uniform(args.beats, LOADS[load_name]),
                                              args.cycles, args.warmup, seed,
                                              buffer=Buffer() if args.buffer else None)
                counts = {name: value for name, value in stats.items() if isinstance(value, int)}
                waits = (f"hosts waiting for credit in {100 * stats['credit_waits']:.1f}% of "
                         f"cycles, " if args.buffer else "")
                print(f"  {load_name}, seed {seed}: least output {min(rates):.3f}, mean "
                      f"{sum(rates) / len(rates):.3f}, most {max(rates):.3f} beat a cycle, "
                      f"{waits}peak input queue {peak} cells, {counts}", flush=True)
        if args.blocked:
            for name, traffic in BLOCKED_CASES:
                sent, count, last, most = blocked_run(design, traffic, args.seeds[0])
                timing = f"the last in cycle {last}" if last is not None else "in 1,500 cycles"
                print(f"  {name}: {sent} of {count} packets for idle outputs committed {timing}, "
                      f"a slot passed over at most {most} times", flush=True)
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

    # Run credit and the starvation guard
    print(f"Credit and the starvation guard, after {STARVE_LIMIT} cycles short of credit",
          flush=True)
    credit_rows, credit_missed = run_credit(args)
    missed += credit_missed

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
        print(f"{name:55s} {variant:21s} {sent:2d} of {count} committed, {timing}")
        if design is BUILT and sent < count:
            missed.append(f"{name}: {count - sent} packets for idle outputs never commit")
    print()
    for case, result, note in credit_rows:
        print(f"{case:65s} {result:14s} {note}")
    print(f"\nProcessor time {time.process_time():.0f} s")

    # Report the built design's missed targets
    for line in missed:
        print(f"TARGET MISSED: {line}")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# Start path queue model
import argparse
import random
from collections import deque


def run(ports, in_depth, out_depth, rd_starts, start_lat, round_lat, beats, load, cycles,
        lanes=8, slots=4, iterations=2, seed=1, any_issue=False, warmup=0):
    rnd = random.Random(seed)
    window = [[deque() for _ in range(lanes)] for _ in range(ports)]
    tokens = [0.0] * ports
    in_queue = [deque() for _ in range(ports)]
    out_queue = [deque() for _ in range(ports)]
    started = [deque() for _ in range(ports)]
    rounds = []
    in_flight_in = [0] * ports
    in_flight_out = [0] * ports
    lane_in_flight = [[0] * lanes for _ in range(ports)]
    sent = [0] * ports
    next_id = 0

    for cycle in range(cycles):
        # Offer packets to random other ports at the paced load
        for i in range(ports):
            tokens[i] += load / beats
            while tokens[i] >= 1:
                lane = rnd.randrange(lanes)
                if len(window[i][lane]) >= slots:
                    break
                dest = rnd.randrange(ports - 1)
                window[i][lane].append(dest + 1 if dest >= i else dest)
                tokens[i] -= 1

        # Commit the matches of the round that ends now, checking room again
        pending = []
        for (due, i, lane, dest) in rounds:
            if due > cycle:
                pending.append((due, i, lane, dest))
                continue
            in_flight_in[i] -= 1
            in_flight_out[dest] -= 1
            lane_in_flight[i][lane] -= 1
            if len(in_queue[i]) < in_depth and len(out_queue[dest]) < out_depth:
                next_id += 1
                window[i][lane].popleft()
                in_queue[i].append((dest, next_id))
                out_queue[dest].append(next_id)
        rounds = pending

        # Request with each lane's oldest packet not in a round, where room is predicted
        requests = {}
        for i in range(ports):
            if len(in_queue[i]) + in_flight_in[i] >= in_depth:
                continue
            for lane in range(lanes):
                if lane_in_flight[i][lane] < len(window[i][lane]):
                    dest = window[i][lane][lane_in_flight[i][lane]]
                    if len(out_queue[dest]) + in_flight_out[dest] < out_depth:
                        requests.setdefault(i, []).append((lane, dest))

        # Match with random grants and accepts
        used_in, used_out, matches = set(), set(), []
        for _ in range(iterations):
            offers, grants = {}, {}
            for i, reqs in requests.items():
                if i not in used_in:
                    for (lane, dest) in reqs:
                        if dest not in used_out:
                            offers.setdefault(dest, []).append((i, lane))
            for dest, cands in offers.items():
                i, lane = rnd.choice(cands)
                grants.setdefault(i, []).append((lane, dest))
            for i, got in grants.items():
                lane, dest = rnd.choice(got)
                used_in.add(i)
                used_out.add(dest)
                matches.append((i, lane, dest))
        for (i, lane, dest) in matches:
            rounds.append((cycle + round_lat, i, lane, dest))
            in_flight_in[i] += 1
            in_flight_out[dest] += 1
            lane_in_flight[i][lane] += 1

        # Issue the head packet of each read engine when it owns its column
        # With any_issue the engine takes its oldest started packet that owns a column.
        for i in range(ports):
            for packet in list(started[i]):
                dest, ident, ready = packet[0], packet[1], packet[2]
                if ready <= cycle and out_queue[dest][0] == ident:
                    packet[3] -= 1
                    if cycle >= warmup:
                        sent[dest] += 1
                    if packet[3] == 0:
                        started[i].remove(packet)
                        out_queue[dest].popleft()
                    break
                if not any_issue:
                    break

        # Start the oldest waiting packet of each input with room in its engine
        for i in range(ports):
            if in_queue[i] and len(started[i]) < rd_starts:
                dest, ident = in_queue[i].popleft()
                started[i].append([dest, ident, cycle + start_lat, beats])

    return [count / (cycles - warmup) for count in sent]


def main():
    parser = argparse.ArgumentParser(description="Beats a cycle per output with commit-order starts")
    parser.add_argument("--ports", type=int, default=32)
    parser.add_argument("--in-depth", type=int, nargs="+", default=[1, 2, 3, 4, 6, 8])
    parser.add_argument("--out-depth", type=int, default=12)
    parser.add_argument("--rd-starts", type=int, default=6)
    parser.add_argument("--start-lat", type=int, default=5)
    parser.add_argument("--round-lat", type=int, default=6)
    parser.add_argument("--beats", type=int, default=2)
    parser.add_argument("--load", type=float, default=400.0 / 460.8)
    parser.add_argument("--cycles", type=int, default=3000)
    parser.add_argument("--warmup", type=int, default=0, help="cycles before the count starts")
    parser.add_argument("--seeds", type=int, nargs="+", default=[1])
    parser.add_argument("--any-issue", action="store_true",
                        help="let a read engine issue any started packet that owns its column")
    args = parser.parse_args()

    # Sweep the input queue depth
    print(f"{args.ports} ports, {args.beats}-beat packets, load {args.load:.3f} beat a cycle"
          f"{', any started packet issues' if args.any_issue else ''}")
    for depth in args.in_depth:
        for seed in args.seeds:
            rates = run(args.ports, depth, args.out_depth, args.rd_starts, args.start_lat,
                        args.round_lat, args.beats, args.load, args.cycles, seed=seed,
                        any_issue=args.any_issue, warmup=args.warmup)
            print(f"IN_DEPTH {depth}, seed {seed}: minimum output {min(rates):.3f}, "
                  f"mean {sum(rates) / len(rates):.3f} beat a cycle", flush=True)


if __name__ == "__main__":
    main()

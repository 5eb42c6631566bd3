#!/usr/bin/env python3
"""Availability table of the window testbench's sparse case"""
import collections
import itertools
import sys

PASS_LIMIT = 8
SLOTS = 4
PASS_BOUND = PASS_LIMIT + SLOTS - 1
YOUNGEST = SLOTS - 1


def step(state, avail, by_time):
    """Apply one cycle's choice to (counts, pending, urgent order) and return the new state."""
    counts, pending, order = state

    # Find the packets that can bid: free or due, with their output available
    bids = [pending[i] <= 1 and avail[i] for i in range(SLOTS)]
    pick = None
    decided = False
    if any(bids):
        urgent = [i for i in order if bids[i]]
        if not by_time:
            urgent.sort()
        if urgent:
            pick = urgent[0]
            decided = len(urgent) > 1 and pick != min(urgent)
        else:
            due = [i for i in range(SLOTS) if bids[i] and pending[i] == 1]
            pick = due[0] if due else bids.index(True)

    # Count the passes and queue the packets that turn urgent
    new_counts = list(counts)
    new_pending = [max(p - 1, 0) for p in pending]
    new_order = [i for i in order if i != pick]
    for i in range(SLOTS):
        if i == pick:
            new_counts[i] = 0
            new_pending[i] = 3
        elif bids[i]:
            limit = PASS_BOUND + 1 if i == YOUNGEST else PASS_LIMIT
            if new_counts[i] < limit:
                new_counts[i] += 1
                if new_counts[i] == PASS_LIMIT:
                    new_order.append(i)
    return (tuple(new_counts), tuple(new_pending), tuple(new_order)), decided


def main():
    # Search breadth first with urgent packets taken oldest first
    # The four packets never commit, and every output can be available or not in every cycle.
    # The shortest table that passes the youngest packet over PASS_BOUND times is taken.
    print("sparse_pattern: searching with urgent packets taken oldest first", file=sys.stderr)
    empty = ((0,) * SLOTS, (0,) * SLOTS, ())
    parent = {empty: None}
    frontier = collections.deque([empty])
    goal = None
    while frontier and goal is None:
        state = frontier.popleft()
        for avail in itertools.product((0, 1), repeat=SLOTS):
            nxt, _ = step(state, avail, False)
            if nxt in parent:
                continue
            parent[nxt] = (state, avail)
            frontier.append(nxt)
            if nxt[0][YOUNGEST] > PASS_BOUND:
                goal = nxt
                break
    if goal is None:
        sys.exit("sparse_pattern: no table passes the youngest packet over the bound")

    # Walk back from the goal to the table
    table = []
    state = goal
    while parent[state]:
        state, avail = parent[state]
        table.append(avail)
    table.reverse()
    print(f"sparse_pattern: {len(parent)} states searched, table of {len(table)} cycles",
          file=sys.stderr)

    # Replay the table with urgent packets in the order in which they became urgent
    state = empty
    decisions = 0
    most = 0
    for avail in table:
        state, decided = step(state, avail, True)
        decisions += decided
        most = max(most, state[0][YOUNGEST])
    print(f"sparse_pattern: in the order of urgency the youngest packet is passed over in at most "
          f"{most} cycles, {decisions} choices differ from the oldest urgent packet", file=sys.stderr)
    if decisions == 0:
        sys.exit("sparse_pattern: the order of urgency decides no choice of this table")

    # Print the table, oldest packet in the top bit
    print(", ".join("4'b" + "".join(str(bit) for bit in avail) for avail in table))


if __name__ == "__main__":
    main()

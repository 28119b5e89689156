#!/usr/bin/env python3
# =============================================================================
# match_timing.py : reachable timing states of the matcher proof harness
# =============================================================================
"""Explore every timing state of the matcher and derandomizer harness.

The model keeps what decides when reads issue and records are taken: the
phase, the refused phase, the crossings since the last stream request, the
queued read plans, the read in issue, the answers on the way, the reserved
and waiting output entries and the derandomizer's requests. Record contents,
crossings and BCIDs are left out. The script prints the largest queue
occupancy and record wait, and the per-phase maxima that the proof harness
states as invariants.
"""

import argparse
import sys

LAST_PHASE = 9
STREAM_PHASE = 0
RELEASE_PHASE = 2
FRAME_DECIDE = 1
L1A_DECIDE = 8
FRAME_XINGS = 4
OUT_DEPTH = 4
WIN_MAX = 5
IDLE = (False, False, False)


def l1a_plans():
    plans = set()
    for length in range(1, WIN_MAX + 1):
        for pre in range(length):
            first = 1 if pre == 0 else 0
            last = first + length - 1
            read_last = last + (1 if pre == length - 1 else 0)
            plans.add((first, last, read_last, False))
    return sorted(plans)


def stream_plan(length):
    return (0, length - 1, length - 1, True)


def step(state, l1a, frame, ready):
    (phase, refused, gap, answers, issue, position, reserved, queue, out,
     pending, waiting, rec_wait, l1a_now) = state

    # Records to the derandomizer
    response = answers[2]
    out_push = response[0] and response[1]
    rec_valid = len(out) > 0
    rec_ready = len(pending) != waiting
    out_pop = rec_valid and rec_ready
    rec_done = out_pop and out[0]

    # Read issue
    if queue:
        first, last, read_last, _ = queue[0]
        window = first <= position <= last
        win_last = position == last
        request_last = position == read_last
    else:
        window = win_last = request_last = False
    free = not issue[0] or ready
    room = not window or reserved != OUT_DEPTH
    load = free and bool(queue) and room

    # Slot decision of the waiting request
    decide = False
    if waiting:
        decide = (phase == FRAME_DECIDE) if pending[-1] else (phase == L1A_DECIDE)

    request = l1a if l1a is not None else (stream_plan(frame) if frame else None)
    next_answers = ((issue[0] and ready, issue[1], issue[2]), answers[0], answers[1])
    next_answers = tuple(a if a[0] else IDLE for a in next_answers)
    if load:
        next_issue = (True, window, win_last)
    elif free:
        next_issue = IDLE
    else:
        next_issue = issue
    next_position = ((0 if request_last else position + 1) if load else position)
    next_reserved = reserved + (1 if load and window else 0) - (1 if out_pop else 0)
    next_queue = queue[1:] if load and request_last else queue
    next_out = out[1:] if out_pop else out
    if out_push:
        next_out = next_out + (response[2],)
    next_pending = pending[1:] if rec_done else pending
    if request is not None:
        next_queue = next_queue + (request,)
        next_pending = next_pending + (frame is not None,)
    next_waiting = waiting + (request is not None) - decide
    next_rec_wait = rec_wait + 1 if rec_valid and not rec_ready else 0
    if frame:
        next_gap = 0
    elif phase == LAST_PHASE and gap != FRAME_XINGS:
        next_gap = gap + 1
    else:
        next_gap = gap
    next_l1a_now = l1a is not None or (l1a_now and phase != LAST_PHASE)
    next_phase = 0 if phase == LAST_PHASE else phase + 1
    return (next_phase, refused, next_gap, next_answers, next_issue, next_position,
            next_reserved, next_queue, next_out, next_pending, int(next_waiting),
            next_rec_wait, next_l1a_now)


def successors(state, plans):
    phase, refused, gap = state[0], state[1], state[2]
    l1as = [None] + (plans if phase == RELEASE_PHASE else [])
    frames = list(range(1, gap + 1)) if phase == STREAM_PHASE else []
    for ready in ([True, False] if phase == refused else [True]):
        for l1a in l1as:
            yield step(state, l1a, None, ready)
        for frame in frames:
            yield step(state, None, frame, ready)


def figures(state):
    (phase, _, gap, _, issue, position, _, queue, _, _, _, _, l1a_now) = state
    reads = [plan[2] + 1 for plan in queue]
    unissued = sum(reads) - position + (1 if issue[0] else 0)
    new = int(l1a_now) + (1 if gap == 0 else 0)
    older = max(len(queue) - new, 0)
    older_reads = sum(reads[:older]) - (position if older else 0)
    return phase, unissued + gap, older_reads, len(queue), older


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.parse_args()
    plans = l1a_plans()
    start = [(phase, refused, FRAME_XINGS, (IDLE,) * 3, IDLE, 0, 0, (), (), (), 0, 0, False)
             for phase in range(LAST_PHASE + 1) for refused in range(LAST_PHASE + 1)]
    seen = set(start)
    frontier = list(start)
    while frontier:
        following = []
        for state in frontier:
            for successor in successors(state, plans):
                if successor not in seen:
                    seen.add(successor)
                    following.append(successor)
        frontier = following

    backlog = [0] * (LAST_PHASE + 1)
    older = [0] * (LAST_PHASE + 1)
    count = [0] * (LAST_PHASE + 1)
    older_count = [0] * (LAST_PHASE + 1)
    for state in seen:
        phase, state_backlog, state_older, state_count, state_older_count = figures(state)
        older_count[phase] = max(older_count[phase], state_older_count)
        backlog[phase] = max(backlog[phase], state_backlog)
        older[phase] = max(older[phase], state_older)
        count[phase] = max(count[phase], state_count)
    wait = max(state[11] for state in seen)

    print("states              %d" % len(seen))
    print("queue occupancy     %d" % max(count))
    print("record wait         %d" % wait)
    print("phase               " + " ".join("%3d" % p for p in range(LAST_PHASE + 1)))
    print("backlog             " + " ".join("%3d" % v for v in backlog))
    print("older reads         " + " ".join("%3d" % v for v in older))
    print("queue by phase      " + " ".join("%3d" % v for v in count))
    print("older requests      " + " ".join("%3d" % v for v in older_count))
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# =============================================================================
# match_timing.py : reachable timing states of the matcher proof harness
# =============================================================================
"""Explore every timing state of the matcher and derandomizer harness.

The model keeps what decides when reads issue and records are taken: the
phase, the refused phase, the crossings since the last stream request, the
queued read plans, the read in issue, the answers on the way, the reserved
and waiting output entries and the derandomizer's requests. Record contents,
crossings and BCIDs are left out. Each held request also carries its age in
crossings. The script prints the largest queue occupancy and record wait,
and the limits that the proof harness states as invariants: maxima by phase,
by phase and refused phase, and the deadlines of its best-case schedule.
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


def accept(phase, refused, cycle):
    """Cycle in which a read on the port in the given cycle is accepted."""
    return cycle + 1 if (phase + cycle) % (LAST_PHASE + 1) == refused else cycle


def schedule(state, extra=None):
    """Best-case schedule of the harness: every read accepted but in the
    refused phase, every record taken at once, and a window read loaded only
    when the record four places ahead of it has left. Returns the completion
    cycles of the requests whose last window read is on the way, oldest
    first, and of the queued ones by queue place."""
    (phase, refused, _, answers, issue, position, _, queue, out, _, _, _, _) = state
    if extra:
        queue = queue + (extra,)
    items = [(place, last) for place, last in enumerate(out)]
    for stage in (2, 1, 0):
        if answers[stage][0] and answers[stage][1]:
            items.append((3 - stage, answers[stage][2]))
    load = 0
    if issue[0]:
        load = accept(phase, refused, 0)
        if issue[1]:
            items.append((load + 4, issue[2]))
    pops = []
    flying = []
    for ready, last in items:
        pops.append(max(pops[-1] + 1, ready) if pops else ready)
        if last:
            flying.append(pops[-1] + 1)
    queued = []
    for place, (first, last, read_last, _) in enumerate(queue):
        for read in range(position if place == 0 else 0, read_last + 1):
            window = first <= read <= last
            cycle = load
            if window and len(pops) >= OUT_DEPTH:
                cycle = max(cycle, pops[len(pops) - OUT_DEPTH] + 1)
            load = accept(phase, refused, cycle + 1)
            if window:
                pops.append(max(pops[-1] + 1, load + 4) if pops else load + 4)
                if read == last:
                    queued.append((place, pops[-1] + 1))
    return flying, queued


def next_frame(state):
    """Longest frame of the next stream phase and the cycles until it."""
    phase, gap = state[0], state[2]
    length = min(gap + 1, FRAME_XINGS) if phase != STREAM_PHASE else gap
    return length, (LAST_PHASE + 1 - phase) % (LAST_PHASE + 1)


def aged(state, ages, l1a, frame, ready):
    following = step(state, l1a, frame, ready)
    ages = list(ages)
    released = l1a is not None or bool(frame)
    if len(following[9]) < len(state[9]) + released:
        ages = ages[1:]
    if released:
        ages.append(0)
    if state[0] == LAST_PHASE:
        ages = [age + 1 for age in ages]
    return following, tuple(ages)


def explore():
    plans = l1a_plans()
    start = [((phase, refused, FRAME_XINGS, (IDLE,) * 3, IDLE, 0, 0, (), (), (), 0, 0, False), ())
             for phase in range(LAST_PHASE + 1) for refused in range(LAST_PHASE + 1)]
    seen = set(start)
    frontier = list(start)
    while frontier:
        following = []
        for state, ages in frontier:
            phase, refused, gap = state[0], state[1], state[2]
            l1as = [None] + (plans if phase == RELEASE_PHASE else [])
            frames = list(range(1, gap + 1)) if phase == STREAM_PHASE else []
            for ready in ([True, False] if phase == refused else [True]):
                choices = [(l1a, None) for l1a in l1as] + [(None, frame) for frame in frames]
                for l1a, frame in choices:
                    successor = aged(state, ages, l1a, frame, ready)
                    if successor not in seen:
                        seen.add(successor)
                        following.append(successor)
        frontier = following
    return seen


def table(title, rows):
    print(title)
    for name, values in rows:
        print("  %-18s" % name + " ".join("%3d" % value for value in values))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.parse_args()
    seen = explore()
    phases = range(LAST_PHASE + 1)
    by_phase = {}
    by_refused = {}
    deadline = {}

    def high(store, key, value):
        store[key] = max(store.get(key, value), value)

    for state, ages in seen:
        (phase, refused, gap, answers, issue, position, _, queue, out, pending, _, _, _) = state
        reads = [plan[2] + 1 for plan in queue]
        unissued = sum(reads) - position + (1 if issue[0] else 0)
        new = int(state[12]) + (1 if gap == 0 else 0)
        older = max(len(queue) - new, 0)
        older_reads = sum(reads[:older]) - (position if older else 0)
        frames = sum(1 for plan in queue if plan[3])
        held_frames = sum(1 for kind in pending if kind)
        for name, value in (("backlog", unissued + gap), ("older reads", older_reads),
                            ("queue", len(queue)), ("older requests", older),
                            ("held", len(pending)), ("queued frames", frames),
                            ("queued L1As", len(queue) - frames), ("held frames", held_frames),
                            ("held L1As", len(pending) - held_frames),
                            ("output entries", len(out)), ("oldest age", max(ages + (0,)))):
            high(by_phase, (name, phase), value)
        high(by_refused, ("older reads", phase, refused), older_reads)
        high(by_refused, ("two crossings old", phase, refused), sum(1 for age in ages if age >= 2))

        flying, queued = schedule(state)
        for place, done in enumerate(flying):
            high(deadline, (pending[place], refused), 10 * ages[place] + phase + done)
        for place, done in queued:
            back = len(queue) - 1 - place
            age = ages[len(ages) - 1 - back]
            high(deadline, (queue[place][3], refused), 10 * age + phase + done)
        length, wait = next_frame(state)
        if length:
            _, queued = schedule(state, (0, length - 1, length - 1, True))
            for place, done in queued:
                if place == len(queue):
                    high(deadline, ("next frame", refused), done - wait)

    print("states              %d" % len(seen))
    print("queue occupancy     %d" % max(len(state[7]) for state, _ in seen))
    print("record wait         %d" % max(state[11] for state, _ in seen))
    print("oldest held request %d crossings" % max(max(ages + (0,)) for _, ages in seen))
    names = ["backlog", "older reads", "queue", "older requests", "held", "queued frames",
             "queued L1As", "held frames", "held L1As", "output entries", "oldest age"]
    table("By phase            " + " ".join("%3d" % phase for phase in phases),
          [(name, [by_phase[(name, phase)] for phase in phases]) for name in names])
    for name in ("older reads", "two crossings old"):
        table("%s, by phase (rows) and refused phase %s" % (
            name.capitalize(), " ".join("%d" % refused for refused in phases)),
              [("phase %d" % phase, [by_refused[(name, phase, refused)] for refused in phases])
               for phase in phases])
    table("Deadline from the start of the crossing, by refused phase",
          [("L1A", [deadline[(False, refused)] for refused in phases]),
           ("frame", [deadline[(True, refused)] for refused in phases]),
           ("next frame", [deadline[("next frame", refused)] for refused in phases])])
    return 0


if __name__ == "__main__":
    sys.exit(main())

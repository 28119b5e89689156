#!/usr/bin/env python3
# =============================================================================
# match_timing.py : reachable timing states of the matcher proof harness
# =============================================================================
"""Explore every timing state of the matcher and its record consumer.

The model keeps what decides when reads issue and records are taken: the
phase, the refused phase, the crossings since the last stream request, the
queued read plans, the read in issue, the answers on the way, the reserved
and waiting output entries and the requests not yet complete at the
consumer, which takes records by the slot-decision rule. Record contents,
crossings and BCIDs are left out. Phases are those of the proof harness, one
behind the port phase: a stream request arrives in phase 0, an L1A and a
regional request in phase 2.

The search starts from every phase and refused phase with the matcher and
the consumer empty, as after reset. With --empty-queue it starts instead
from every state with an empty queue: any reads in issue and in flight,
any output entries reserved or waiting, and any requests with records still
to take. Those requests are decided, except for those of the current
crossing that have not reached their decision phase and have no record
offered. These states hold every state in which the queue can empty once
the lag of a crossing cut short has passed. The record wait printed from
them overstates the design's, because they let the records of an undecided
request be in flight in any phase.

The script prints the largest queue occupancy and record wait over every
reachable state, with their limits by phase. A state whose queue holds more
than --cap requests is not explored further and the bounds are then reported
as unbounded, because the read backlog can grow without end.
"""

import argparse
import itertools
import sys

LAST_PHASE = 9
STREAM_PHASE = 0
RELEASE_PHASE = 2
FRAME_DECIDE = 1
L1A_DECIDE = 8
FRAME_XINGS = 4
OUT_DEPTH = 6
WIN_MAX = 5
IDLE = (False, False, False)
READ_PLAIN = (True, False, False)
READ_WINDOW = (True, True, False)
READ_WINDOW_LAST = (True, True, True)
R3_PLAN = (0, 0, 0, False)


def l1a_plans(lengths):
    plans = set()
    for length in lengths:
        for pre in range(length):
            first = 1 if pre == 0 else 0
            last = first + length - 1
            read_last = last + (1 if pre == length - 1 else 0)
            plans.add((first, last, read_last, False))
    return sorted(plans)


def stream_plan(length):
    return (0, length - 1, length - 1, True)


def step(state, frame, l1a, r3, ready):
    (phase, refused, gap, answers, issue, position, reserved, queue, out,
     pending, waiting, rec_wait) = state

    # Records to the consumer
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

    # Slot decisions: the waiting requests all belong to one phase, a frame
    # to phase 1, an L1A and the regional request behind it to phase 8
    decided = 0
    if waiting:
        if pending[-1] and phase == FRAME_DECIDE:
            decided = waiting
        if not pending[-1] and phase == L1A_DECIDE:
            decided = waiting

    # Requests of the cycle in release order
    requests = []
    if frame:
        requests.append(stream_plan(frame))
    if l1a is not None:
        requests.append(l1a)
    if r3:
        requests.append(R3_PLAN)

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
    next_queue = next_queue + tuple(requests)
    next_pending = next_pending + tuple(plan[3] for plan in requests)
    next_waiting = waiting + len(requests) - decided
    next_rec_wait = rec_wait + 1 if rec_valid and not rec_ready else 0
    if frame:
        next_gap = 0
    elif phase == LAST_PHASE and gap != FRAME_XINGS:
        next_gap = gap + 1
    else:
        next_gap = gap
    next_phase = 0 if phase == LAST_PHASE else phase + 1
    return (next_phase, refused, next_gap, next_answers, next_issue, next_position,
            next_reserved, next_queue, next_out, next_pending, next_waiting, next_rec_wait)


def decided_on_time(phase, waiting, pending):
    # Undecided requests all arrived in the current crossing
    if waiting == 0:
        return True
    if pending[-1]:
        return waiting == 1 and phase == FRAME_DECIDE
    return waiting <= 2 and RELEASE_PHASE < phase <= L1A_DECIDE


def reset_starts():
    return [(phase, refused, FRAME_XINGS, (IDLE,) * 3, IDLE, 0, 0, (), (), (), 0, 0)
            for phase in range(LAST_PHASE + 1) for refused in range(LAST_PHASE + 1)]


def empty_queue_starts():
    # Reads from oldest to newest: output entries, answers, the read in issue.
    # An answer that is not a window record never reaches the output.
    starts = []
    for out_length in range(OUT_DEPTH + 1):
        for out in itertools.product((False, True), repeat=out_length):
            for answers in itertools.product((IDLE, READ_WINDOW, READ_WINDOW_LAST), repeat=3):
                for issue in (IDLE, READ_PLAIN, READ_WINDOW, READ_WINDOW_LAST):
                    lasts = list(out) + [answer[2] for answer in reversed(answers) if answer[0]]
                    if issue[1]:
                        lasts.append(issue[2])
                    if len(lasts) > OUT_DEPTH or (lasts and not lasts[-1]):
                        continue
                    requests = sum(lasts)
                    offered = sum(out) + (1 if out and not out[-1] else 0)
                    for newest_frame in ((False, True) if requests else (None,)):
                        pending = (False,) * (requests - 1) + (newest_frame,) if requests else ()
                        for waiting in range(requests - offered + 1):
                            for phase in range(LAST_PHASE + 1):
                                if not decided_on_time(phase, waiting, pending):
                                    continue
                                for refused in range(LAST_PHASE + 1):
                                    starts.append((phase, refused, FRAME_XINGS, answers, issue, 0,
                                                   len(lasts), (), tuple(out), pending, waiting, 0))
    return starts


def explore(lengths, stream, r3, cap, empty_queue):
    plans = l1a_plans(lengths)
    start = empty_queue_starts() if empty_queue else reset_starts()
    seen = set(start)
    frontier = list(start)
    capped = False
    while frontier:
        following = []
        for state in frontier:
            if len(state[7]) > cap:
                capped = True
                continue
            phase, refused, gap = state[0], state[1], state[2]
            l1as = [None] + (plans if phase == RELEASE_PHASE else [])
            r3s = [False, True] if r3 and phase == RELEASE_PHASE else [False]
            frames = [None]
            if stream and phase == STREAM_PHASE:
                frames += list(range(1, gap + 1))
            for ready in ([True, False] if phase == refused else [True]):
                for frame in frames:
                    for l1a in l1as:
                        for with_r3 in r3s:
                            successor = step(state, frame, l1a, with_r3, ready)
                            if successor not in seen:
                                seen.add(successor)
                                following.append(successor)
        frontier = following
    return seen, capped


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--win-len", type=int, nargs="+", default=list(range(1, WIN_MAX + 1)),
                        help="window lengths an L1A may have (default 1 to 5)")
    parser.add_argument("--no-stream", action="store_true", help="no stream requests")
    parser.add_argument("--r3", action="store_true", help="regional requests in any crossing")
    parser.add_argument("--cap", type=int, default=12,
                        help="queue occupancy beyond which the backlog counts as unbounded")
    parser.add_argument("--empty-queue", action="store_true",
                        help="start from every state with an empty queue")
    args = parser.parse_args()

    seen, capped = explore(args.win_len, not args.no_stream, args.r3, args.cap, args.empty_queue)
    print("window lengths      %s" % " ".join(str(length) for length in args.win_len))
    print("stream requests     %s" % ("no" if args.no_stream else "yes"))
    print("regional requests   %s" % ("yes" if args.r3 else "no"))
    print("start               %s" % ("empty queue" if args.empty_queue else "reset"))
    print("states              %d" % len(seen))
    if capped:
        print("queue occupancy     unbounded (more than %d)" % args.cap)
        print("record wait         unbounded")
        return 0
    print("queue occupancy     %d" % max(len(state[7]) for state in seen))
    print("record wait         %d" % max(state[11] for state in seen))
    by_phase = {}
    for state in seen:
        phase = state[0]
        for name, value in (("queue", len(state[7])), ("output entries", len(state[8])),
                            ("held", len(state[9])), ("record wait", state[11])):
            by_phase[(name, phase)] = max(by_phase.get((name, phase), 0), value)
    print("By phase            " + " ".join("%3d" % phase for phase in range(LAST_PHASE + 1)))
    for name in ("queue", "output entries", "held", "record wait"):
        print("  %-18s" % name + " ".join("%3d" % by_phase[(name, phase)]
                                           for phase in range(LAST_PHASE + 1)))
    return 0


if __name__ == "__main__":
    sys.exit(main())

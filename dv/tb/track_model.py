#!/usr/bin/env python3
"""Tracking loop of the design specification in floating point, against a top-level log."""

import sys

import numpy as np

STEP = 2.0**18
INTEG_MAX = 2.0**23 - 1
INTEG_MIN = -(2.0**23)
FIELDS = {1: "read DQS", 4: "write DQS"}

# Log lines, one event each:
#   B subchannels nibbles ranks code_width
#   C cycle subch rank nibble field      a commit of a tracked field
#   F cycle subch                        fence or tracking disable
#   E cycle subch kp ki dead_band step D0 .. Dn-1   an interval expiry
#   M cycle subch rank nibble field move  a tracking write at the port
#   W rise close subch                   a granted PHY-update window closing
#   Z cycle                              end of the log


def shape(u, dead_band, step, move_max):
    magnitude = np.floor(abs(u) / STEP + 0.5)
    if magnitude <= dead_band:
        return 0
    return int(np.sign(u) * min(magnitude, step, move_max))


class Loop:
    def __init__(self, subch, nibbles, ranks, code_width):
        self.nibbles = nibbles
        self.move_max = 2 ** (code_width - 1) - 1
        self.integ = np.zeros((subch, nibbles))
        self.real_integ = np.zeros((subch, nibbles))
        self.clamped = np.zeros((subch, nibbles), dtype=bool)
        self.pending = np.zeros((subch, nibbles), dtype=int)
        self.pending_ranks = np.zeros((subch, nibbles, ranks), dtype=bool)
        self.pending_cycle = np.zeros((subch, nibbles), dtype=np.int64)
        self.committed = np.zeros((subch, ranks, nibbles), dtype=bool)
        self.errors = []
        self.updates = 0
        self.moves = 0
        self.bound_checks = 0
        self.worst_rounding = 0.0

    def error(self, text):
        self.errors.append(text)

    def commit(self, s, r, n, field):
        if field == 1:
            self.committed[s, r, n] = True
            self.pending[s, n] = 0
            self.pending_ranks[s, n, :] = False

    def clear(self, s):
        self.integ[s, :] = 0.0
        self.real_integ[s, :] = 0.0
        self.clamped[s, :] = False
        self.pending[s, :] = 0
        self.pending_ranks[s, :, :] = False

    def expire(self, cycle, s, kp, ki, dead_band, step, counts):
        for n in range(self.nibbles):
            # a nibble with a move still pending skips its update
            if self.pending[s, n] != 0:
                continue
            d = counts[n]
            self.integ[s, n] = min(max(self.integ[s, n] + ki * d, INTEG_MIN), INTEG_MAX)
            self.real_integ[s, n] += ki * d
            if self.integ[s, n] != self.real_integ[s, n]:
                self.clamped[s, n] = True
            u = kp * d + self.integ[s, n]
            move = shape(u, dead_band, step, self.move_max)
            self.updates += 1

            # Against the unclamped real-valued loop only the rounding to whole steps may
            # differ, where neither the dead band nor a limit shapes the move
            exact = (kp * d + self.real_integ[s, n]) / STEP
            if not self.clamped[s, n] and dead_band + 0.5 < abs(exact) < min(step, self.move_max) - 0.5:
                self.bound_checks += 1
                deviation = abs(move - exact)
                self.worst_rounding = max(self.worst_rounding, deviation)
                if deviation > 0.5:
                    self.error(f"cycle {cycle} subchannel {s} nibble {n}: move {move}, real-valued loop {exact:.3f}")
            if move != 0 and self.committed[s, :, n].any():
                self.pending[s, n] = move
                self.pending_ranks[s, n, :] = self.committed[s, :, n]
                self.pending_cycle[s, n] = cycle

    def land(self, cycle, s, r, n, field, move):
        self.moves += 1
        if field != 1:
            return
        if self.pending[s, n] == 0 or not self.pending_ranks[s, n, r]:
            self.error(f"cycle {cycle} subchannel {s} rank {r} nibble {n}: read DQS move {move} with none predicted")
            return
        if move != self.pending[s, n]:
            self.error(f"cycle {cycle} subchannel {s} rank {r} nibble {n}: read DQS move {move}, model {self.pending[s, n]}")
        self.pending_ranks[s, n, r] = False
        if not self.pending_ranks[s, n].any():
            self.pending[s, n] = 0


    def window(self, rise, close, s):
        # every move pending when the request rose belongs to this window's batch
        for n in range(self.nibbles):
            if self.pending[s, n] != 0 and self.pending_cycle[s, n] < rise:
                self.error(f"cycle {close} subchannel {s} nibble {n}: model move {self.pending[s, n]} from cycle {self.pending_cycle[s, n]} not in the window requested at {rise}")


def check(path):
    with open(path) as handle:
        lines = [line.split() for line in handle if line.strip()]
    if not lines or lines[0][0] != "B":
        return None, ["log has no build line"]
    loop = Loop(*(int(v) for v in lines[0][1:5]))
    end = None
    for fields in lines[1:]:
        kind = fields[0]
        values = [int(v) for v in fields[1:]]
        if kind == "C":
            loop.commit(values[1], values[2], values[3], values[4])
        elif kind == "F":
            loop.clear(values[1])
        elif kind == "E":
            cycle, s, kp, ki, dead_band, step = values[:6]
            loop.expire(cycle, s, kp, ki, dead_band, step, [float(v) for v in values[6:6 + loop.nibbles]])
        elif kind == "M":
            loop.land(*values[:6])
        elif kind == "W":
            loop.window(*values[:3])
        elif kind == "Z":
            end = values[0]
        else:
            loop.error(f"unknown line kind {kind}")
    if end is None:
        loop.error("log ends without its closing line")
    for s, n in zip(*np.nonzero(loop.pending)):
        loop.error(f"subchannel {s} nibble {n}: model move {loop.pending[s, n]} from cycle {loop.pending_cycle[s, n]} never landed")
    if loop.updates == 0:
        loop.error("no interval expiry in the log")
    return loop, loop.errors


def main():
    if len(sys.argv) != 2:
        print("usage: track_model.py <log>")
        return 2
    try:
        loop, errors = check(sys.argv[1])
    except (OSError, ValueError, IndexError) as problem:
        loop, errors = None, [f"cannot read {sys.argv[1]}: {problem}"]
    for line in errors[:20]:
        print(f"track_model mismatch: {line}")
    if loop is not None:
        print(f"track_model: updates={loop.updates} moves={loop.moves} bound_checks={loop.bound_checks} "
              f"worst_rounding_steps={loop.worst_rounding:.3f} bound_steps=0.5")
    if errors:
        print(f"track_model FAILED: {len(errors)} mismatches")
        return 1
    print("track_model PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())

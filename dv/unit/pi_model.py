#!/usr/bin/env python3
"""Floating-point model of the tracking PI loop, checked against a sequence file."""

import sys

import numpy as np

STEP = 2.0**18
INTEG_BOUND = 16 * STEP
RD_DQS = 1


def step_limit(step, move_max):
    return min(step, move_max)


def shape(u, dead_band, step, move_max):
    """Move for output u (in 2^-18 steps) and whether the step limit cut it."""
    magnitude = abs(u)
    if magnitude <= dead_band * STEP:
        return 0, False
    rounded = np.floor(magnitude / STEP + 0.5)
    limit = step_limit(step, move_max)
    if rounded > limit:
        return int(np.sign(u) * limit), True
    return int(np.sign(u) * rounded), False


def limit_move(move, limit):
    return int(max(-limit, min(limit, move)))


class Loop:
    """The loop of one build: integrators, pending read DQS moves and committed ranks."""

    def __init__(self, subch, nibbles, ranks, code_width):
        self.nibbles = nibbles
        self.move_max = 2 ** (code_width - 1) - 1
        self.integ = np.zeros((subch, nibbles))
        self.pending = np.zeros((subch, nibbles), dtype=int)
        self.pending_ranks = np.zeros((subch, nibbles, ranks), dtype=bool)
        self.pending_since = np.zeros((subch, nibbles), dtype=np.int64)
        # Step limit of each pending move, taken at its first write (0 before it)
        self.pending_limit = np.zeros((subch, nibbles), dtype=int)
        # Moves that a disable or fence found landed on no rank. Their first
        # write may still land, and they are gone by the next expiry otherwise.
        self.unsure = np.zeros((subch, nibbles), dtype=bool)
        self.committed = np.zeros((subch, ranks, nibbles), dtype=bool)
        self.figures = {"updates": 0, "moves": 0, "bound_checks": 0, "worst_rounding": 0.0,
                        "holds": 0, "largest_integrator": 0.0}

    def commit(self, s, r, n, field):
        if field == RD_DQS:
            self.committed[s, r, n] = True
            self.pending_ranks[s, n, r] = False
            if not self.pending_ranks[s, n].any():
                self.drop(s, n)

    def drop(self, s, n):
        self.pending[s, n] = 0
        self.pending_ranks[s, n, :] = False
        self.pending_limit[s, n] = 0
        self.unsure[s, n] = False

    def clear(self, s):
        """Disable or fence: a move that landed on some rank keeps the rest."""
        self.integ[s, :] = 0.0
        for n in range(self.nibbles):
            if self.pending[s, n] != 0 and self.pending_limit[s, n] == 0:
                self.unsure[s, n] = True

    def expire(self, cycle, s, kp, ki, dead_band, step, counts):
        """One interval expiry. Returns the mismatches against the stated error bound."""
        errors = []
        for n in range(self.nibbles):
            if self.unsure[s, n]:
                self.drop(s, n)
            if self.pending[s, n] != 0:
                continue
            d = float(counts[n])
            integ = self.integ[s, n] + ki * d
            u = kp * d + integ
            move, limited = shape(u, dead_band, step, self.move_max)
            self.figures["updates"] += 1
            if limited:
                self.figures["holds"] += 1
            else:
                self.integ[s, n] = integ
                self.figures["largest_integrator"] = max(self.figures["largest_integrator"],
                                                         abs(integ) / STEP)
                if abs(integ) >= INTEG_BOUND:
                    errors.append(f"cycle {cycle} subchannel {s} nibble {n}: integrator "
                                  f"{integ / STEP:.3f} steps, past the 16-step bound")

            # Bound against the real-valued output: rounding to whole steps only
            exact = u / STEP
            if move != 0 and not limited:
                error = abs(abs(move) - abs(exact))
                self.figures["bound_checks"] += 1
                self.figures["worst_rounding"] = max(self.figures["worst_rounding"], error)
                if error > 0.5:
                    errors.append(f"cycle {cycle} subchannel {s} nibble {n}: move {move} is "
                                  f"{error:.3f} steps from the real-valued output")
            if move == 0 and abs(exact) > max(dead_band, 0.5) and step_limit(step, self.move_max) > 0:
                errors.append(f"cycle {cycle} subchannel {s} nibble {n}: no move with the "
                              f"output at {exact:.3f} steps")

            if move != 0 and self.committed[s, :, n].any():
                self.pending[s, n] = move
                self.pending_ranks[s, n, :] = self.committed[s, :, n]
                self.pending_since[s, n] = cycle
                self.pending_limit[s, n] = 0
                self.unsure[s, n] = False
        return errors

    def land(self, cycle, s, r, n, move, limit):
        """A read DQS write that landed. The limit is the step in force when
        the first write of its move was issued, and every rank of the move
        lands the same value."""
        self.figures["moves"] += 1
        if self.pending[s, n] == 0 or not self.pending_ranks[s, n, r]:
            return [f"cycle {cycle} subchannel {s} rank {r} nibble {n}: move {move} not predicted"]
        errors = []
        self.unsure[s, n] = False
        if self.pending_limit[s, n] == 0:
            self.pending_limit[s, n] = step_limit(limit, self.move_max)
            self.pending[s, n] = limit_move(self.pending[s, n], self.pending_limit[s, n])
        elif step_limit(limit, self.move_max) != self.pending_limit[s, n]:
            errors.append(f"cycle {cycle} subchannel {s} rank {r} nibble {n}: step limit "
                          f"{limit}, the move's first write had {self.pending_limit[s, n]}")
        expected = int(self.pending[s, n])
        if move != expected:
            errors.append(f"cycle {cycle} subchannel {s} rank {r} nibble {n}: move {move}, "
                          f"model {expected}")
        self.pending_ranks[s, n, r] = False
        if not self.pending_ranks[s, n].any():
            self.drop(s, n)
        return errors

    def unlanded(self):
        return [f"subchannel {s} nibble {n}: model move {self.pending[s, n]} from cycle "
                f"{self.pending_since[s, n]} never landed"
                for s, n in zip(*np.nonzero(self.pending)) if not self.unsure[s, n]]


def check_lines(lines):
    """Replays a sequence given as lists of fields. Returns (mismatches, figures)."""
    if not lines or lines[0][0] != "B":
        return ["sequence has no build line"], {}
    subch, nibbles, ranks, code_width = (int(v) for v in lines[0][1:5])
    loop = Loop(subch, nibbles, ranks, code_width)
    errors = []
    end = None

    for fields in lines[1:]:
        kind = fields[0]
        if kind == "C":
            _, s, r, n, field = (int(v) for v in fields[1:6])
            loop.commit(s, r, n, field)
        elif kind == "F":
            loop.clear(int(fields[2]))
        elif kind == "E":
            cycle, s, kp, ki, dead_band, step = (int(v) for v in fields[1:7])
            counts = [int(v) for v in fields[7:7 + nibbles]]
            if len(counts) != nibbles:
                errors.append(f"cycle {cycle}: expiry line with {len(counts)} sums")
                continue
            errors += loop.expire(cycle, s, kp, ki, dead_band, step, counts)
        elif kind == "M":
            cycle, s, r, n, field, move, limit = (int(v) for v in fields[1:8])
            if field == RD_DQS:
                errors += loop.land(cycle, s, r, n, move, limit)
        elif kind == "Z":
            end = int(fields[1])
        else:
            errors.append(f"unknown line kind {kind}")

    if end is None:
        errors.append("sequence ends without its closing line")
    errors += loop.unlanded()
    if loop.figures["updates"] == 0:
        errors.append("no update in the sequence")
    return errors, loop.figures


def check(path):
    with open(path) as handle:
        lines = [line.split() for line in handle if line.strip()]
    return check_lines(lines)


def main():
    if len(sys.argv) != 2:
        print("usage: pi_model.py <sequence file>")
        return 2
    try:
        errors, figures = check(sys.argv[1])
    except (OSError, ValueError, IndexError) as problem:
        errors, figures = [f"cannot read {sys.argv[1]}: {problem}"], {}
    for line in errors[:20]:
        print(f"pi_model mismatch: {line}")
    if figures:
        print(f"pi_model: {figures['updates']} updates, {figures['moves']} moves, "
              f"{figures['holds']} integrator holds at the step limit, "
              f"{figures['bound_checks']} bound checks, worst rounding {figures['worst_rounding']:.3f} steps "
              f"(bound 0.5 step), largest integrator {figures['largest_integrator']:.2f} steps (bound 16)")
    if errors:
        print(f"pi_model FAILED: {len(errors)} mismatches")
        return 1
    print("pi_model PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())

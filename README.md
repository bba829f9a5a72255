# Cochin-PHY

Cochin-PHY is a DDR5 PHY training and drift-tracking controller in SystemVerilog.
It trains and tracks up to eight 40-bit subchannels (x4 devices, ten nibbles,
up to two ranks by default) with one shared sweep-and-compare engine, which a
deficit-round-robin scheduler hands to one subchannel at a time in slices that
each run inside a DFI PHY-master window. Tracking lands its corrections in
PHY-update windows, and a subchannel that misbehaves is fenced without touching
the others. One clock, the 333 MHz DFI clock.

```
             APB4                     per subchannel: DFI PHY-master / PHY-update
              |                                 ^        |
        +-----v-----+   config   +----------+   |  +-----v----+
        | coc_regs  |----------->| coc_sched|---+--| coc_dfi  |---- window flags
        | pages,    |  jobs      | queues,  | slice+-+--------+          |
        | tables    |            | DRR,     | grant  |                   |
        +-----+-----+            | budgets  |        |                   |
              | step table       +----------+        v                   |
              |                                +-----------+  commands   |
              +------------------------------->|  coc_seq  |-------------+--> command port
                                               | sequencer |             |
   read capture ---> +---------+  pass vector  |           |  delay reqs |
   WL / gate samples | coc_cmp |-------------->|           |-----+       |
                     +---------+               +-----+-----+     |       |
                                                     | codes     v       v
                     +---------+   centers           |      +----------------+
                     | coc_eye |<--------------------+      |    coc_dly     |--> delay port
                     +---------+                            | shadow RAM,    |
   phase detector -> +-----------+  moves (delta writes)    | window check   |
                     | coc_track |------------------------->|                |
                     +-----------+                          +----------------+
```

## Features that work today

- The full top level with every unit: APB register pages, step and
  mode-register tables over APB, shadow readback, scheduler with job queues,
  deficit round robin and budget windows, both DFI handshakes with timeouts,
  fencing and recovery, the table-driven sequencer, the 640-bit compare, the
  streaming eye search with wrap handling, the tracking loop and the delay
  port with its shadow RAM.
- One subchannel's read per-bit deskew and centering end to end through every
  unit, over many slices, checked against a transaction-level model and a
  plant model.

See the known issues below for what is not built or not yet shown by a test.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| read centers within one step of the plant's true center | 99% | see below | `make test` (`rd_center`) |

## Use

```
make lint     # Verilator -Wall and slang on the minimum, default and maximum builds
make test     # unit and top-level tests on fixed seeds
make elab     # Yosys elaboration: no latch, loop, undriven or multiply driven net
make model    # Murphi models of the handshakes and the delay pipeline (needs rumur)
make mutants  # one-line RTL faults against their catching tests
```

The CI test command is `make lint test elab`, run by `.ci/run`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | the RTL, `coc.f` file list, `coc_pkg.sv` shared types |
| `dv/` | testbenches, models, the regression list and the mutant table |
| `doc/` | design and interface specifications, verification plan, design review, protocol models |
| `syn/` | elaboration and synthesis scripts |
| `sw/` | the C register header |

## Known issues

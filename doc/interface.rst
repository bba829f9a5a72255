Cochin-PHY interface specification
==================================

This document gives what is seen at the ports and registers of ``coc_top``.
The behaviour behind them is in the Cochin-PHY design specification. All
signals are sampled on the rising edge of ``clk_i``. Widths below use the
default build (``NumSubch`` 8, ``NumNibbles`` 10, ``NumRanks`` 2,
``CodeWidth`` 7), and ``[s]`` marks a per-subchannel vector.

Top-level ports
---------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Timing and reset
   * - ``clk_i``
     - in
     - 1
     - DFI clock, 333 MHz
   * - ``rst_ni``
     - in
     - 1
     - may change at any time. The block enters reset at the second rising edge at which it is low, and every port works and can complete transfers until then. It leaves reset at the second rising edge at which ``rst_ni`` is high. A low pulse of two clock periods is always taken, and the clock must run while it lasts (design specification, Reset)
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - APB4 control
   * - ``paddr_i``
     - in
     - 16
     - byte address, bits 1:0 ignored
   * - ``pwdata_i``, ``pstrb_i``, ``pprot_i``
     - in
     - 32, 4, 3
     - ``pstrb_i`` must be all ones for register writes (else ``pslverr``), ``pprot_i`` is ignored
   * - ``prdata_o``, ``pready_o``, ``pslverr_o``
     - out
     - 32, 1, 1
     - low in reset
   * - ``dfi_phymstr_req_o[s]``
     - out
     - 1
     - registered, low in reset
   * - ``dfi_phymstr_type_o[s]``
     - out
     - 2
     - page ``MSTR_CFG.type``, latched at the request rise, zero while the request is low
   * - ``dfi_phymstr_cs_state_o[s]``
     - out
     - ``NumRanks``
     - every rank of the build, valid with the request, because a slice can go on with a next job of other ranks
   * - ``dfi_phymstr_ack_i[s]``
     - in
     - 1
     - from the memory controller
   * - ``dfi_phyupd_req_o[s]``
     - out
     - 1
     - registered, low in reset
   * - ``dfi_phyupd_type_o[s]``
     - out
     - 2
     - page ``MSTR_CFG.upd_type``
   * - ``dfi_phyupd_cs_state_o[s]``
     - out
     - ``NumRanks``
     - every rank of the build, valid with the request
   * - ``dfi_phyupd_ack_i[s]``
     - in
     - 1
     - from the memory controller
   * - ``rd_valid_i[s]``, ``rd_data_i[s]``
     - in
     - 1, 640
     - one burst of captured read data, no backpressure
   * - ``wl_valid_i[s]``, ``wl_fb_i[s]``
     - in
     - 1, ``NumNibbles``
     - write-leveling feedback per nibble
   * - ``gate_valid_i[s]``, ``gate_dqs_i[s]``
     - in
     - 1, ``NumNibbles``
     - read-gate DQS samples per nibble
   * - ``pd_valid_i[s]``, ``pd_early_i[s]``, ``pd_late_i[s]``
     - in
     - 1, 4 per nibble
     - phase-detector counts of one cycle of live reads
   * - ``cmd_valid_o``, ``cmd_ready_i``
     - out, in
     - 1
     - command handshake, valid low in reset
   * - ``cmd_o``
     - out
     - ``cmd_t``
     - subchannel, kind, rank, all-banks flag, bank, row, column, MR address, MR data
   * - ``cmd_wdata_o``
     - out
     - 640
     - the write burst of a WR, valid with it
   * - ``dly_valid_o``, ``dly_ready_i``
     - out, in
     - 1
     - delay write handshake, valid low in reset
   * - ``dly_write_o``
     - out
     - ``dly_write_t``
     - subchannel, rank, nibble, bit, field, code
   * - ``fenced_o[s]``, ``busy_o[s]``, ``trained_o[s]``, ``tracking_o[s]``
     - out
     - 1
     - status flags, low in reset
   * - ``irq_o[s]``
     - out
     - 1
     - level interrupt, the OR of enabled, set interrupt status bits

Command port
------------

A command transfers in a cycle where ``cmd_valid_o`` and ``cmd_ready_i`` are
both high. ``cmd_valid_o`` is high only for the subchannel that owns the engine
and only in cycles where that subchannel's PHY-master window is granted and
``dfi_phymstr_ack_i`` is high in the same cycle. When the acknowledge falls,
``cmd_valid_o`` falls in that cycle without a transfer. It also falls without
a transfer in the cycle in which the owner is fenced for a port stall (design
specification, Handshakes and fencing). Apart from these cases, a valid
command stays stable until it transfers. A WR carries its burst on
``cmd_wdata_o`` in the same cycle, with beat ``b`` of DQ ``d`` at bit
``b*4*NumNibbles + d``.

.. list-table::
   :header-rows: 1

   * - ``cmd_kind_e``
     - Code
     - Fields used
   * - ``CMD_ACT``
     - 0
     - rank, bank, row
   * - ``CMD_RD``
     - 1
     - rank, bank, column
   * - ``CMD_WR``
     - 2
     - rank, bank, column, ``cmd_wdata_o``
   * - ``CMD_PRE``
     - 3
     - rank, bank, or all banks with ``all_banks``
   * - ``CMD_REF``
     - 4
     - rank, all banks with ``all_banks``
   * - ``CMD_MRW``
     - 5
     - rank, MR address, MR data
   * - ``CMD_MRR``
     - 6
     - rank, MR address

Delay write port
----------------

A write transfers in a cycle where ``dly_valid_o`` and ``dly_ready_i`` are both
high. ``dly_valid_o`` is high only while the write's own subchannel has a
granted window with its acknowledge high in the same cycle: the PHY-master
window for sequencer writes and the PHY-update window for tracking writes.

The port carries two streams, sequencer writes and tracking writes. While both
have a write waiting, the port offers them in alternate cycles, so a write
that does not transfer can be replaced in the next cycle by the other
stream's write, which always belongs to another subchannel, and it is offered
again in the cycle after. In the turn of a stream whose write has just lost
its window the port shows no valid. A write that has been on offer without a
transfer is therefore on offer again, unchanged, in the next cycle or the one
after, with two exceptions:

* When its acknowledge falls, the write is dropped without a transfer.
  ``dly_valid_o`` falls in that cycle if the write is on offer.
* In the cycle in which its subchannel is fenced for a port stall of the
  write's own window (design specification, Port stalls), the write is
  dropped without a transfer, whether or not it is on offer in that cycle.

Writes of one stream transfer in the order they were issued. The order
between sequencer and tracking writes is free, because they never target one
subchannel at the same time. A write waiting at the port is offered at least
every other cycle, so a PHY that is always ready takes at least one write
every two cycles from each stream that keeps writes waiting. A stall cycle of
a window needs a write of that window refused in that cycle or the cycle
before, and the design specification (Port stalls) says which of these
cycles count.

.. list-table::
   :header-rows: 1

   * - ``dly_field_e``
     - Code
     - Scope
   * - ``DLY_RD_DQ``
     - 0
     - per bit
   * - ``DLY_RD_DQS``
     - 1
     - per nibble, bit ignored
   * - ``DLY_GATE_COARSE``
     - 2
     - per nibble, code is a cycle count
   * - ``DLY_GATE_FINE``
     - 3
     - per nibble
   * - ``DLY_WR_DQS``
     - 4
     - per nibble
   * - ``DLY_WR_DQ``
     - 5
     - per bit
   * - ``DLY_HOST_VREF``
     - 6
     - per nibble, code is a Vref setting

Read capture and training samples
---------------------------------

A valid read capture of the owner during a compare step counts as one burst of
that step. Captures of other subchannels, and of the owner outside a step, are
ignored by the engine. An MRR returns the value of the device of nibble ``n``
on DQ ``4n``, bit ``i`` on beat ``i``. Phase-detector counts of a subchannel
are ignored from the cycle its PHY-master request rises to the cycle after its
acknowledge falls. ``pd_late_i`` counts the samples of a cycle in which the data
was late against read DQS (DQS sampled early), which ask for more read DQS
delay, and ``pd_early_i`` the samples in which the data was early, which ask
for less.

APB
---

Every access takes at least one wait state (``pready_o`` is low in the first
cycle of the access phase). Accesses stretch further during the RAM
initialization sweep after reset and for shadow readback. An unmapped address
returns ``pslverr`` and changes nothing. Reads of write-only and reserved bits
return zero.

.. list-table::
   :header-rows: 1

   * - Address
     - Region
   * - ``0x0000`` to ``0x00FF``
     - global page
   * - ``0x1000 + s*0x100``
     - page of subchannel ``s``
   * - ``0x2000`` to ``0x27FF``
     - step tables, kind ``k`` entry ``e`` at ``0x2000 + k*0x100 + e*8`` (low word) and ``+4`` (high word)
   * - ``0x3000`` to ``0x307F``
     - mode-register table, entry ``i`` at ``0x3000 + i*4``
   * - ``0x8000`` to ``0xFFFF``
     - shadow readback, subchannel ``s``, rank ``r``, nibble ``n``, slot ``f`` at ``0x8000 + s*0x1000 + r*0x400 + n*0x40 + f*4``

A mode-register-table write while the engine is not idle returns ``pslverr``
and changes nothing. A step-table write while the engine enable is set, or
while the engine is not idle, returns ``pslverr`` and changes nothing, so
the tables stay as they were when the engine was enabled. Table reads are
always allowed.

A write that would leave the engine enabled with settings that break the
no-progress, table, budget or grant rule of the design specification
(Scheduling) returns ``pslverr`` and changes nothing. This covers the global
``CTRL`` write that enables the engine and, while it is enabled, writes to
the global ``QUANTUM``, ``SLICE_MIN``, ``RELEASE_ALLOW`` and ``PORT_STALL``
and to a page's ``CTRL``, ``WEIGHT``, ``BUDGET``, ``SLICE_MAX``,
``MSTR_TIMEOUT``, ``UPD_TIMEOUT`` and ``DATA_TIMEOUT``. The rules are
evaluated on the settings after the write, clamps applied, over the enabled
pages, and the table rule on the step tables as they were read at the last
engine enable. A write that disables the engine or a page is never refused.
``STATUS.fairness_unmet`` of an enabled page is set while its settings are
outside the fairness rule, and it follows the last write to a register that
the rules read within ``14*NumSubch + 7`` cycles of that write's response
(119 at the default build).
It refuses nothing.

A register read completes with exactly one wait state. A write to one of the
registers listed above completes with exactly ``8*NumSubch + 4`` wait states
(68 at the default build), whether or not the engine is enabled, because the
rules are checked one product a cycle, eight for each page. A global
``CTRL`` write that sets the engine enable while it is clear first reads
every entry of the seven step tables, which adds ``7*33 + 2`` wait states
(233) plus one for every cycle in which the sequencer reads the table RAM.
Every other register write, a mode-register table write and the low word of
a step entry complete with exactly one. A step-table read takes at least two wait
states and the high word of a step entry at least one. The sequencer has
priority at the table RAM, but after eight consecutive cycles of table reads
it leaves the RAM free for one cycle. A step-table access therefore waits
through at most eight sequencer reads beyond its own minimum, however the
sequencer uses the table, so a read completes with at most ten wait states
and a write with at most nine. A shadow readback takes at least three plus
the grant delay of the delay unit.
Writes to read-only registers are ignored without error.
Writes to unmapped offsets of a page return ``pslverr``. Rank bits at or
above ``NumRanks`` in a job write are dropped. A write of one to ``CTRL`` bit
8 also writes bits 0 and 1, so firmware keeps them as they are when it
recovers a subchannel. A transfer whose setup phase fell inside a reset is
served once the reset and the initialization sweep have ended.

A step entry is written low word first. The low word waits in a holding
register, and the write of the high word stores the whole entry at the high
word's entry address, so firmware writes the low word of an entry just before
its high word. Reading either word returns the RAM contents. Both words are
refused while the engine is busy, and a refused write leaves the holding
register unchanged. Kind 7 entries are stored but never run.

``STATUS.recovering`` is set when a fence clears while the dirty record is
set, and clears when the cleanup window has cleared the record or the
subchannel is fenced again. ``IRQ_STATUS.recovered`` is set when recovery is
complete: in the cycle the fence clears if the record is clean, and otherwise
in the cycle the cleanup clears it. ``STATUS.fenced`` clears when the fence
clears.

``IRQ_STATUS.job_done`` is set in the cycle a job completes and stays set
until it is cleared. A job completes at the end of its last slice, or, when
the slice goes on with the next job (design specification, Job ends inside a
slice), as soon as its last epilogue has run. Several jobs can therefore
complete in one slice. ``JOB_COUNT`` counts each of them, while the status bit
shows only that at least one job has completed since it was last cleared.
``JOB_COUNT`` counts completed jobs only, so a job that fails moves neither.

A job leaves its queue when it becomes the active job. After a job that ends
its slice, the next one does so in the cycle in which that job completes, and
``STATUS.busy`` is low in that cycle only. A job started inside a slice
leaves its queue in the cycle in which its first prologue passes its fit
check, and ``STATUS.busy`` stays set from the job before it.

For a dead lane ``ERROR_INFO`` names the nibble with bit
0. For a port stall of a slice (``ERR_PORT_STALL``) it names the kind and rank
the slice was working on, with nibble and bit 0, and a port stall of a
PHY-update window gives a handshake record.

``ERROR_INFO`` records the first cause error (bits 1 to 11) that arrives while
no cause bit stays set. When the sequencer and the handshake unit report in
the same cycle, the sequencer's record wins, and a handshake record has kind,
rank, nibble and bit zero. ``IRQ_STATUS.error`` is set by any event that sets
an ``ERROR`` bit, and ``irq_o`` changes in the same cycle as ``IRQ_STATUS``.

The access types of the register tables are these.

.. list-table::
   :header-rows: 1

   * - Access
     - Read
     - Write
   * - RO
     - the current value
     - ignored, no ``pslverr``
   * - RW
     - the last value written, after the clamps and masks of the field, with reserved bits zero
     - stores the word
   * - WO
     - zero
     - acts (a job submit), stores nothing readable
   * - W1C
     - the current bits
     - a one clears its bit and a zero leaves it. Only the units set bits

We call the cycle before ``pready_o`` rises the decision cycle of an access.
A read returns the register as it stands in the decision cycle, and a write
takes effect at its end, so the new value is in place in the cycle in which
``pready_o`` is high. A job submit and a recover reach the units in that
cycle.

The global ``STATUS`` is zero in reset, but because no access completes before
the initialization sweep is done, the first read returns ``0x3``, and the
table gives that value. The tables and the readback window read as follows
after the sweep.

.. list-table::
   :header-rows: 1

   * - Region
     - Access
     - After reset
   * - step tables
     - RW, 64-bit entries written as two words, writes refused while the engine is busy
     - every word zero, so every entry is ``OP_END``
   * - mode-register table
     - RW, [15:0], writes refused while the engine is busy
     - every entry zero
   * - shadow readback
     - RO, a write returns ``pslverr``
     - code zero and committed flag clear in every slot

Global page
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x00``
     - ``ID``
     - RO
     - ``0x434F4331``
     - block identifier
   * - ``0x04``
     - ``PARAMS``
     - RO
     - build
     - [3:0] ``NumSubch``, [11:8] ``NumNibbles``, [19:16] ``NumRanks``, [27:24] ``CodeWidth``
   * - ``0x08``
     - ``CTRL``
     - RW
     - 0
     - [0] engine enable
   * - ``0x0C``
     - ``STATUS``
     - RO
     - ``0x3``
     - [0] initialization done, [1] engine idle, [4] owner valid, [10:8] owner
   * - ``0x10``
     - ``QUANTUM``
     - RW
     - 135
     - [11:0] quantum unit in cycles
   * - ``0x14``
     - ``BUDGET_WINDOW``
     - RW
     - 65,536
     - [19:0] budget window in cycles
   * - ``0x18``
     - ``SLICE_MIN``
     - RW
     - 444
     - [11:0] minimum useful slice in cycles
   * - ``0x1C``
     - ``RELEASE_ALLOW``
     - RW
     - 64
     - [9:0] release allowance in cycles
   * - ``0x20``
     - ``IRQ_SUMMARY``
     - RO
     - 0
     - [7:0] ``irq_o``
   * - ``0x24``
     - ``PORT_STALL``
     - RW
     - 16
     - [9:0] port-stall limit in cycles (design specification, Handshakes and fencing)

``STATUS.engine_idle`` (bit 1) is clear from the cycle in which a slice's
PHY-master request rises, and set again in the last cycle of the request
after a release, or once a lost window's slice has been abandoned.

Subchannel page
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x00``
     - ``CTRL``
     - RW
     - 0
     - [0] enable, [1] tracking enable, which also makes a page that is alone with work rest after each slice (design specification, Rest of a lone tracking page), [8] recover (write one, reads zero)
   * - ``0x04``
     - ``JOB_INITIAL``
     - WO
     - 0
     - submit an initial job: [6:0] kinds, [11:8] ranks
   * - ``0x08``
     - ``JOB_FIRMWARE``
     - WO
     - 0
     - submit a firmware job, same fields
   * - ``0x0C``
     - ``JOB_PERIODIC``
     - RW
     - 0
     - the periodic job, same fields. A write also submits it once.
   * - ``0x10``
     - ``WEIGHT``
     - RW
     - 4
     - [7:0] weight
   * - ``0x14``
     - ``BUDGET``
     - RW
     - 65,536
     - [19:0] DFI cycles per budget window
   * - ``0x18``
     - ``SLICE_MAX``
     - RW
     - 4,096
     - [12:0] slice maximum, values above 4,096 read back as 4,096
   * - ``0x1C``
     - ``MSTR_TIMEOUT``
     - RW
     - 64, 32
     - [11:0] PHY-master acknowledge timeout, [27:16] release timeout, each clamped at 2,000
   * - ``0x20``
     - ``UPD_TIMEOUT``
     - RW
     - 200, 32, 8
     - [11:0] PHY-update acknowledge timeout (clamped at 2,000), [23:16] backoff, [31:24] response window
   * - ``0x24``
     - ``RECOVER_TIME``
     - RW
     - 64
     - [11:0] cycles both acknowledges must stay low before a fence clears
   * - ``0x28``
     - ``DATA_TIMEOUT``
     - RW
     - 32
     - [15:0] data timeout in cycles, for read data and MRR data alike (0 acts as 1)
   * - ``0x2C``
     - ``PERIODIC_TIMER``
     - RW
     - 0
     - [23:0] periodic interval in cycles, 0 stops the timer
   * - ``0x30``
     - ``MSTR_CFG``
     - RW
     - 0
     - [1:0] PHY-master type, [5:4] PHY-update type
   * - ``0x34``
     - ``TRACK_GAIN``
     - RW
     - 16, 2
     - [7:0] proportional gain, [15:8] integral gain
   * - ``0x38``
     - ``TRACK_CTRL``
     - RW
     - 1, 1, 4,096
     - [3:0] dead band, [7:4] step limit, [31:16] interval in cycles
   * - ``0x3C``
     - ``WR_DRIFT_GAIN``
     - RW
     - 256
     - [15:0] write-drift gain, signed Q8.8
   * - ``0x40``
     - ``STATUS``
     - RO
     - ``0x10``
     - [0] fenced, [1] busy, [2] trained, [3] tracking, [4] dirty, [5] quantum clamped, [6] recovering, [7] fairness unmet, [9:8] initial queue level, [11:10] firmware queue level, [13:12] periodic queue level
   * - ``0x44``
     - ``ERROR``
     - W1C
     - 0
     - bit ``c`` set by error cause ``c`` (``err_cause_e``), [16] submit dropped, [17] periodic missed
   * - ``0x48``
     - ``ERROR_INFO``
     - RO
     - 0
     - the first error since the last clear: [3:0] cause, [6:4] kind, [9:8] rank, [15:12] nibble, [17:16] bit
   * - ``0x4C``
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [0] fence, [1] job done, [2] error, [3] recovered
   * - ``0x50``
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] fence, [1] job done, [2] error, [3] recovered
   * - ``0x54``
     - ``HOST_VREF``
     - RW
     - ``2**(CodeWidth-1)``
     - [7:0] default host Vref, written by a host Vref restore to a nibble whose host Vref was never committed. The low ``CodeWidth`` bits are used
   * - ``0x60``
     - ``FENCE_COUNT``
     - RO
     - 0
     - [15:0] fences
   * - ``0x64``
     - ``REFUSAL_COUNT``
     - RO
     - 0
     - [15:0] PHY-update refusals
   * - ``0x68``
     - ``UPDATE_COUNT``
     - RO
     - 0
     - [15:0] PHY-update windows whose tracking batch drained while the window was open
   * - ``0x6C``
     - ``JOB_COUNT``
     - RO
     - 0
     - [15:0] jobs done
   * - ``0x70``
     - ``MISSED_COUNT``
     - RO
     - 0
     - [15:0] periodic jobs missed
   * - ``0x74``
     - ``DROPPED_COUNT``
     - RO
     - 0
     - [15:0] the queued jobs and the active job that a fence ends unfinished. A job that fails by itself (empty eye, dead lane, data timeout) is not counted

Counters saturate at their maximum.

Mode-register table
~~~~~~~~~~~~~~~~~~~

Entry ``i`` holds [7:0] MR address and [15:8] MR data. Step entries name an
entry by index, so no DRAM mode-register address is fixed in the block.

Shadow readback
~~~~~~~~~~~~~~~

A read returns [7:0] the code and [8] the committed flag of one slot of one
shadow word. Slots 0 to 3 are read DQ of bits 0 to 3, slots 4 to 7 write DQ of
bits 0 to 3, and slots 8 to 12 are read DQS, gate coarse, gate fine, write DQS
and host Vref. Other slots, and subchannels, ranks and nibbles beyond the
build, are unmapped. The window is read-only, so a write to it returns
``pslverr``. A readback waits behind the delay pipeline and sequencer reads
for a grant delay of 0 to 16 cycles, so it completes with 3 to 19 wait
states. Which delay writes it sees is given under accesses that meet.

Every slot has its own committed flag, which only a commit of that slot sets,
so the flags of read DQ and write DQ are per bit. For example, a read DQ bit
that has had no passing code in every read centering since reset reads
``0x000`` even when the other bits of its nibble read as committed, and the
PHY then holds a code that the shadow does not.

Accesses that meet
~~~~~~~~~~~~~~~~~~

APB carries one transfer at a time, so two APB accesses never meet. The table
gives the outcome wherever an APB access and a unit meet on one register,
table entry or RAM word. "Same cycle" means the decision cycle of the access,
or for a submit or recover the cycle in which ``pready_o`` is high.
Configuration registers (the RW registers of both pages) are written only by
APB, so no unit update meets them.

.. list-table::
   :header-rows: 1

   * - Meeting
     - Outcome
   * - ``ERROR`` or ``IRQ_STATUS`` write of one and a unit event setting the same bit in the same cycle
     - the bit stays set, because the event wins over the clear. ``irq_o`` follows both in that cycle
   * - ``ERROR`` write clearing the last set cause bits and a new cause in the same cycle
     - the new cause's bit is set and ``ERROR_INFO`` takes the new record, because no earlier cause bit stays set
   * - ``ERROR_INFO`` read and a cause event in the same cycle
     - the read returns the record before the event. ``ERROR_INFO`` is only ever replaced by a new record, and clearing ``ERROR`` leaves it as it was
   * - ``IRQ_ENABLE`` write and an interrupt event in the same cycle
     - both take effect in that cycle, and ``irq_o`` is the OR of the new status bits under the new enables
   * - counter or ``STATUS`` read and a unit event in the same cycle
     - the read returns the value before the event, and the next read sees it
   * - job submit and a job start taking the head of the same queue in the same cycle
     - the start frees its place first, so a submit to a full queue is taken when a job leaves the queue in that cycle
   * - ``BUDGET_WINDOW`` write and the budget window in progress
     - the write applies to the window in progress. Its count goes on, and the window ends once the count reaches the new value, or in the next cycle (the cycle in which ``pready_o`` is high) when the count has already passed it
   * - ``JOB_PERIODIC`` write and the periodic timer firing in the same cycle
     - the written job enters the periodic queue first, then the timer's job. When only one place is free the timer's job is counted as missed (``ERROR.periodic_missed``, ``MISSED_COUNT``)
   * - job submit and a job start inside a slice
     - the job tried is the head of the first non-empty queue two cycles before its predecessor's completion sets ``IRQ_STATUS.job_done`` (the cycle from which reads of ``IRQ_STATUS`` and ``JOB_COUNT`` show that completion, and in which ``irq_o`` follows it), which takes every submit whose ``pready_o`` came at least three cycles before that. A job submitted later, of any class, waits behind it. When the tried job's prologue does not fit, it stays queued, and the next grant carries the head in class order at the slice end, which can be the later submit
   * - fence of the owner while the slice tries its next job
     - the window is lost before the job leaves its queue, and the fence flushes it with the queue (``DROPPED_COUNT``). The job that completed before it stays counted in ``JOB_COUNT``
   * - PHY-master acknowledge falling while its request is high and the owner's code step or MRR is under way, with a job of another page queued
     - the owner is fenced and its window closed, as for any acknowledge that falls early (design specification, Handshakes and fencing), and its step or MRR ends with the window. The next owner's job runs as it would alone, and none of its results, MRR data included, comes from the cut step or MRR
   * - page or engine enable cleared during a slice
     - a job that the slice is already trying still starts when its prologue fits. No other job is started inside the slice after the write
   * - job submit and a fence of the same subchannel
     - the job never runs. A submit that arrives while ``fenced_o`` is high is dropped and sets ``ERROR.submit_dropped``. One that arrived earlier is flushed by the fence and counted in ``DROPPED_COUNT``
   * - ``CTRL`` recover write and a fence
     - the recover acts only if ``fenced_o`` is already high when it arrives. Otherwise it is ignored, even in the cycle the fence is raised, and firmware writes it again after reading ``STATUS.fenced``
   * - ``CTRL`` write clearing tracking enable and a tracking batch of the same subchannel
     - the batch writes the later ranks of every read DQS move whose first write was issued before the write takes effect, starts no other move and closes its window. The moves not started are dropped
   * - tracking interval expiry and a PHY-update window of the same subchannel
     - a read DQS move that becomes pending while the window's batch runs is not written in that window. The next window writes it on every rank where read DQS has been committed, in ascending rank order. ``dfi_phyupd_req_o`` does not rise while the moves of an expiry are still being computed, and a request already up is not withdrawn for it (design specification, Tracking)
   * - ``CTRL`` recover and a read DQS move that the fence cut between ranks
     - once the fence clears, ``dfi_phyupd_req_o`` rises under the usual request rules, even with tracking disabled, and the first window writes only the rest of the cut moves on the ranks where they had not landed. A cut move that landed on no rank is dropped
   * - step-table or mode-register-table write and a sequencer read
     - never in the same cycle. Step-table writes are refused with ``pslverr`` unless the global ``STATUS.engine_idle`` is set and the engine enable is clear, and mode-register-table writes unless ``STATUS.engine_idle`` is set. A write is stored in a cycle with no sequencer read. A mode-register table written between two slices of a job is used from the job's next slice on, so firmware changes tables while no job is active
   * - engine-enable write and a sequencer read of the step tables
     - the walk of the tables reads only in cycles with no sequencer read, so it waits one cycle for each of them
   * - step-table read and a sequencer read in the same cycle
     - the sequencer reads first and APB waits, at most eight cycles as stated above
   * - low word of a step entry and a read of that entry
     - the read returns the RAM entry without the held low word until the high word is written
   * - shadow readback and a commit or tracking move of the same word
     - the readback returns the word with every delay write that transferred at least two cycles before ``pready_o`` rises, and none that transferred later. A scratch or restore write never changes the shadow
   * - shadow readback and sequencer or pipeline reads of the shadow RAM
     - the pipeline and the sequencer go first, and the readback waits within the bound given under shadow readback
   * - any access and the initialization sweep after reset
     - the access waits until every sweep is done, so it never meets a sweep write

Step table entries
------------------

Each entry is 64 bits: [63:60] the opcode and [59:0] its arguments. An entry
is written as two 32-bit words, low word first. Reserved fields must be zero.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Code
     - Arguments, from bit 59 down
   * - ``OP_END``
     - 0
     - none, ends the table
   * - ``OP_MRW``
     - 1
     - reserved, MRR destination [22:21], MR table index [20:16], wait [15:0]
   * - ``OP_MRR``
     - 2
     - as ``OP_MRW``. Destination 0 discards, 1 and 2 hand the low and high oscillator count byte to tracking
   * - ``OP_CMD``
     - 3
     - reserved, kind [42:40], all banks [39], bank [38:34], row [33:16], wait [15:0]
   * - ``OP_WAIT``
     - 4
     - reserved, wait [15:0]
   * - ``OP_SWEEP``
     - 5
     - reserved [59:56], field [55:53], pattern kind [52] (0 fixed, 1 PRBS), write first [51], hysteresis [50:48], threshold [47:40], bursts [39:32], burst gap [31:24], settle [23:16], pattern or seed [15:0]
   * - ``OP_VREF``
     - 6
     - reserved, target [49] (0 host, 1 DRAM), MR table index [48:44], first row [43:36], row count [35:28], row step [27:24], codes per row [23:16], wait [15:0]
   * - ``OP_EPILOGUE``
     - 7
     - none, the entries after it form the epilogue

Wait fields count cycles after the command transfers and before the next
entry starts. MRW and MRR go to the rank being trained. A write-first
``OP_SWEEP`` step has at most 64 bursts, because its columns (16 a burst from
column 0) wrap at 1,024 and burst 64 would overwrite burst 0 before the
reads.

Example step tables
-------------------

The tables below are what firmware programs for a DDR5 part at the default
build, with the DFI clock at 333 MHz (3.0 ns a cycle) and the DRAM at
5,333 MT/s. The top-level tests program exactly these tables. Each kind uses
its own table, and a kind that no job names may keep ``OP_END`` in entry 0.

Wait fields are DDR5 timings rounded up to whole cycles with a little margin:
6 cycles (18 ns) after an ACT for tRCD and after a PRE for tRP, and 8 cycles
(24 ns) after an MRW or MRR for tMRD and tMRR. The host Vref settles in 32
cycles and the DRAM DQ Vref in 50 (150 ns). Every sweep uses the same
fields, listed here once.

.. list-table::
   :header-rows: 1

   * - ``OP_SWEEP`` field
     - Value
     - Reason
   * - pattern kind, pattern
     - fixed, ``0x5A3C``
     - the read training pattern of MR26 and MR27, so a read in training mode returns it
   * - hysteresis
     - 3
     - a glitch of one or two codes neither opens nor splits an eye
   * - threshold
     - 0
     - a bit passes a code only with no error
   * - bursts
     - 3
     - an odd count, so the write-leveling and gate majorities are strict
   * - burst gap
     - 2
     - tCCD_L of two cycles between bursts to one bank group
   * - settle
     - 4
     - cycles for a delay line to settle after its last code write
   * - write first
     - 1 for write centering and write Vref 2D, 0 elsewhere
     - write leveling ignores it

Every kind uses bank 0 and row 0 for its reads and writes. The mode-register
table holds these entries, whose addresses follow the DDR5 map. The other MR2
bits are zero in this example.

.. list-table::
   :header-rows: 1

   * - Entry
     - Word
     - Register and data
     - Use
   * - 0
     - ``0x3C1A``
     - MR26, ``0x3C``
     - read pattern, low byte
   * - 1
     - ``0x5A1B``
     - MR27, ``0x5A``
     - read pattern, high byte
   * - 2
     - ``0x0119``
     - MR25, ``0x01``
     - enter read training mode
   * - 3
     - ``0x0019``
     - MR25, ``0x00``
     - leave read training mode
   * - 4
     - ``0x0202``
     - MR2, ``0x02``
     - enter write leveling
   * - 5
     - ``0x0002``
     - MR2, ``0x00``
     - leave write leveling or read preamble training
   * - 6
     - ``0x0102``
     - MR2, ``0x01``
     - enter read preamble training (read gate)
   * - 7
     - ``0x200A``
     - MR10, ``0x20``
     - DQ Vref, restored while a rank has no trained DRAM Vref
   * - 8
     - ``0x102D``
     - MR45, ``0x10``
     - start the DQS interval oscillator for 256 clocks
   * - 9
     - ``0x002E``
     - MR46
     - oscillator count, low byte
   * - 10
     - ``0x002F``
     - MR47
     - oscillator count, high byte
   * - 11
     - ``0x002D``
     - MR45, ``0x00``
     - stop the oscillator

Each entry below gives its 64-bit value as high word and low word.

Write leveling (kind 0):

.. list-table::
   :header-rows: 1

   * - Entry
     - Value
     - Contents
   * - 0
     - ``0x10000000_00040008``
     - ``OP_MRW`` entry 4, wait 8
   * - 1
     - ``0x50830003_02045A3C``
     - ``OP_SWEEP`` ``DLY_WR_DQS``
   * - 2
     - ``0x70000000_00000000``
     - ``OP_EPILOGUE``
   * - 3
     - ``0x10000000_00050008``
     - ``OP_MRW`` entry 5, wait 8
   * - 4
     - ``0x00000000_00000000``
     - ``OP_END``

Read gate (kind 1):

.. list-table::
   :header-rows: 1

   * - Entry
     - Value
     - Contents
   * - 0
     - ``0x10000000_00060008``
     - ``OP_MRW`` entry 6, wait 8
   * - 1
     - ``0x30000000_00000006``
     - ``OP_CMD`` ACT bank 0 row 0, wait 6
   * - 2
     - ``0x50430003_02045A3C``
     - ``OP_SWEEP`` ``DLY_GATE_COARSE``
   * - 3
     - ``0x50630003_02045A3C``
     - ``OP_SWEEP`` ``DLY_GATE_FINE``
   * - 4
     - ``0x70000000_00000000``
     - ``OP_EPILOGUE``
   * - 5
     - ``0x30000380_00000006``
     - ``OP_CMD`` PRE all banks, wait 6
   * - 6
     - ``0x10000000_00050008``
     - ``OP_MRW`` entry 5, wait 8
   * - 7
     - ``0x00000000_00000000``
     - ``OP_END``

Read centering (kind 2):

.. list-table::
   :header-rows: 1

   * - Entry
     - Value
     - Contents
   * - 0
     - ``0x10000000_00000008``
     - ``OP_MRW`` entry 0, wait 8
   * - 1
     - ``0x10000000_00010008``
     - ``OP_MRW`` entry 1, wait 8
   * - 2
     - ``0x10000000_00020008``
     - ``OP_MRW`` entry 2, wait 8
   * - 3
     - ``0x30000000_00000006``
     - ``OP_CMD`` ACT bank 0 row 0, wait 6
   * - 4
     - ``0x50030003_02045A3C``
     - ``OP_SWEEP`` ``DLY_RD_DQ``
   * - 5
     - ``0x70000000_00000000``
     - ``OP_EPILOGUE``
   * - 6
     - ``0x30000380_00000006``
     - ``OP_CMD`` PRE all banks, wait 6
   * - 7
     - ``0x10000000_00030008``
     - ``OP_MRW`` entry 3, wait 8
   * - 8
     - ``0x00000000_00000000``
     - ``OP_END``

Write centering (kind 3):

.. list-table::
   :header-rows: 1

   * - Entry
     - Value
     - Contents
   * - 0
     - ``0x30000000_00000006``
     - ``OP_CMD`` ACT bank 0 row 0, wait 6
   * - 1
     - ``0x50AB0003_02045A3C``
     - ``OP_SWEEP`` ``DLY_WR_DQ``, write first
   * - 2
     - ``0x70000000_00000000``
     - ``OP_EPILOGUE``
   * - 3
     - ``0x30000380_00000006``
     - ``OP_CMD`` PRE all banks, wait 6
   * - 4
     - ``0x00000000_00000000``
     - ``OP_END``

Read Vref 2D (kind 4) sweeps host Vref rows 20, 24, ... 48 at 4 codes a row
and ends with a per-bit deskew:

.. list-table::
   :header-rows: 1

   * - Entry
     - Value
     - Contents
   * - 0
     - ``0x10000000_00000008``
     - ``OP_MRW`` entry 0, wait 8
   * - 1
     - ``0x10000000_00010008``
     - ``OP_MRW`` entry 1, wait 8
   * - 2
     - ``0x10000000_00020008``
     - ``OP_MRW`` entry 2, wait 8
   * - 3
     - ``0x30000000_00000006``
     - ``OP_CMD`` ACT bank 0 row 0, wait 6
   * - 4
     - ``0x60000140_84040020``
     - ``OP_VREF`` host, first row 20, 8 rows, row step 4, 4 codes a row, wait 32
   * - 5
     - ``0x50230003_02045A3C``
     - ``OP_SWEEP`` row sweep, ``DLY_RD_DQS``
   * - 6
     - ``0x50030003_02045A3C``
     - ``OP_SWEEP`` final deskew, ``DLY_RD_DQ``
   * - 7
     - ``0x70000000_00000000``
     - ``OP_EPILOGUE``
   * - 8
     - ``0x30000380_00000006``
     - ``OP_CMD`` PRE all banks, wait 6
   * - 9
     - ``0x10000000_00030008``
     - ``OP_MRW`` entry 3, wait 8
   * - 10
     - ``0x00000000_00000000``
     - ``OP_END``

Write Vref 2D (kind 5) sweeps DRAM Vref rows 20, 24, ... 48 through MR10:

.. list-table::
   :header-rows: 1

   * - Entry
     - Value
     - Contents
   * - 0
     - ``0x30000000_00000006``
     - ``OP_CMD`` ACT bank 0 row 0, wait 6
   * - 1
     - ``0x60027140_84040032``
     - ``OP_VREF`` DRAM, entry 7, first row 20, 8 rows, row step 4, 4 codes a row, wait 50
   * - 2
     - ``0x50AB0003_02045A3C``
     - ``OP_SWEEP`` row sweep, ``DLY_WR_DQ``, write first
   * - 3
     - ``0x70000000_00000000``
     - ``OP_EPILOGUE``
   * - 4
     - ``0x30000380_00000006``
     - ``OP_CMD`` PRE all banks, wait 6
   * - 5
     - ``0x00000000_00000000``
     - ``OP_END``

Write drift (kind 6) runs the oscillator for 256 clocks (32 cycles), waits
for the count, and hands both bytes to tracking:

.. list-table::
   :header-rows: 1

   * - Entry
     - Value
     - Contents
   * - 0
     - ``0x10000000_00080008``
     - ``OP_MRW`` entry 8, wait 8
   * - 1
     - ``0x40000000_00000030``
     - ``OP_WAIT`` 48
   * - 2
     - ``0x20000000_00290008``
     - ``OP_MRR`` entry 9, destination 1 (low byte), wait 8
   * - 3
     - ``0x20000000_004A0008``
     - ``OP_MRR`` entry 10, destination 2 (high byte), wait 8
   * - 4
     - ``0x70000000_00000000``
     - ``OP_EPILOGUE``
   * - 5
     - ``0x10000000_000B0008``
     - ``OP_MRW`` entry 11, wait 8
   * - 6
     - ``0x00000000_00000000``
     - ``OP_END``

The write kinds here leave the write-drift baseline alone. Firmware that
tracks write drift adds the two ``OP_MRR`` entries of the write drift table
to the epilogue of write centering and write Vref 2D, so each write retrain
reads a fresh baseline. Each ``OP_MRR`` then adds its wait and the data
timeout to the kind's exit cost.

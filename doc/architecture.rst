Mardan-DMC architecture
=======================

Mardan-DMC is built around two identical subchannel pipelines behind a
shared host side. The host side terminates both AXI4 ports, splits bursts
into 64-byte line requests, maps each line to a subchannel and its DRAM
coordinates, and crosses the lines over to the subchannels. Each subchannel
has its own write buffer, which is the ordering point for every line of
that subchannel, a command queue and scheduler, a timing checker, a PHY
port, a chipkill encoder and a two-stage decoder. The register file, the
init sequencer, the error manager and the power manager are shared. The
whole design runs on one 600 MHz clock.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - module
     - instances
     - function
   * - ``mdn_top``
     - 1
     - top level, ties the later maintenance sources off until their units
       exist
   * - ``mdn_host``
     - 1
     - two AXI4 slave ports, burst to line split, address map and capacity
       check per port, 2x2 crossbar with round-robin per subchannel, B
       tracking, 64-line return buffer and R arbiters
   * - ``mdn_subch``
     - 2
     - one subchannel, holding the units below and routing decoded lines
       by tag
   * - ``mdn_wbuf``
     - 2
     - ordering point, 32 write lines, forwarding, merging, fills, poison,
       correction write-back decision, write data for the encoder
   * - ``mdn_sched``
     - 2
     - command queue (``mdn_cmdq``, 32 reads and 32 writes), bank state,
       two-stage FR-FCFS pick, watermarks, batching, page policy and the
       arbitration of every row-command source
   * - ``mdn_timing``
     - 2
     - per-bank, per-bank-group, per-rank and data-bus counters, registered
       ready bits
   * - ``mdn_phy_port``
     - 2
     - slot registers, write-data timing, read-data capture and tagging,
       read timeout, init, low-power and update handshakes
   * - ``mdn_ecc_enc``
     - 2
     - RS(10,8) encoder, one registered stage, poison pattern
   * - ``mdn_ecc_dec``
     - 2
     - RS(10,8) decoder, two stages, location agreement and erasure mode
   * - ``mdn_regs``
     - 1
     - APB4 register file, event counters, error log, interrupts
   * - ``mdn_init_seq``
     - 1
     - init sequence, mode-register write list and ZQ calibration
   * - refresh engine
     - 2
     - refresh debt per rank, pull-in, postponement and forced refresh
   * - row-hammer unit
     - 2
     - per-bank LFSR sampler, aggressor queue, victim refresh, rolling
       activation counter
   * - scrub and error manager
     - 1
     - patrol scrub, per-device error counters, failed-device marking
   * - power manager
     - 1
     - power-down and self-refresh per rank, Q-channel, clock-gate enables

The refresh engine, row-hammer unit, scrub and error manager and power
manager come after the data path. Until then the top level ties their
request inputs to the scheduler off (valid and lock low).

RAMs, clock gates and synchronizers sit behind the wrappers
``mdn_ram_1r1w``, ``mdn_clock_gate``, ``mdn_sync`` and ``mdn_reset_sync``.
``mdn_ram_1r1w`` has a synchronous write with byte enables and a
synchronous read whose data is valid only in the cycle after the read
enable. A read and a write of one address in the same cycle return the old
data, and the contents are not reset. The ASAP7 register-file macros behind
it have a bit write mask, so merges are written in place without a
read-modify-write.

Build sizes
-----------

The sizes are parameters of ``mdn_pkg``. The formal-size build
(``MDN_FORMAL_SIZE``) shrinks the scheduler, timing checker and queues so
the proofs stay small.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - parameter
     - shipped
     - formal size
   * - bank groups per rank (``NUM_BG``)
     - 8
     - 2
   * - banks per bank group (``NUM_BA``)
     - 4
     - 2
   * - ranks per subchannel (``NUM_RANKS``)
     - 2
     - 2
   * - read and write queue entries (``RQ_DEPTH``, ``WQ_DEPTH``)
     - 32, 32
     - 4, 4
   * - return buffer slots (``RB_SLOTS``)
     - 64
     - 8
   * - short and long timing counter bits (``TIME_W``, ``TLONG_W``)
     - 8, 12
     - 4, 4
   * - row bits (``ROW_W``)
     - 18
     - 3

Within a subchannel a bank has the index rank · 32 + bank group · 4 + bank
(in general ``rank*BANKS_PER_RANK + bg*NUM_BA + bank``), and a line is
identified by its full coordinates (rank, bank group, bank, row, line
column), because the address map is a bijection.

Host side
---------

Each port has a split stage that walks a burst beat by beat, coalesces
consecutive beats of one line and emits at most one line request per cycle.
The address map of the port translates the line address in the same stage
and checks it against the capacity. Out-of-range lines never leave the
port. A read line takes a return-buffer slot before it leaves, and a write
line carries a burst tag (``BTAG_W`` bits, so sixteen write bursts per port
can be open) that the B tracker uses to count lines that have passed their
ordering point.

The 2x2 crossbar gives each subchannel a round-robin choice between the two
ports. A port whose head line is for a subchannel that cannot take it
waits, and the other port is not blocked. The ordering point signals
readiness per request kind with registered, conservative ready bits
(``wbuf_host_rd_ready``, ``wbuf_host_wr_ready``): when one is high, one
request of that kind presented in the cycle is accepted.

The address decode of every AR and AW handshake (subchannel and rank of the
first line) goes to the power manager in the handshake cycle as a wake
hint.

The return buffer holds 64 lines of 512 bits in an ``mdn_ram_1r1w``. Each
slot keeps its port, ID, response, poison bit and a link to the next slot
of the same ID in flops, so lines of one ID leave in acceptance order across
both subchannels. The R arbiter of each port picks, oldest first, among
slots whose data has arrived and which head their ID. The RAM has one write
port, and decoded lines cannot be stalled, so each subchannel's return path
has a one-line holding register in front of it and the two take turns.
Forwarded lines from the write buffers use the write port only in free
cycles. A line that heads its ID while R is idle bypasses the RAM from the
decoder to R.

Ordering point
--------------

The write buffer of a subchannel holds 32 write entries. The data is kept
in an ``mdn_ram_1r1w`` of 32 lines of 512 bits, and the byte strobes, the
poison flag, the open flag and the reference counts are kept in flops. Line
requests take effect in the order in which they pass this point.

Reads
~~~~~

A read that finds a write entry of its line is forwarded from the youngest
such entry as soon as that entry's data is complete. A full-line write is
complete at once and a partial write after its fill. Until every waiting
forward, fills included, has read the entry, it is closed to merging and is
neither released nor reused. The entry's WR may still issue and fetch its
data meanwhile, and the entry stays allocated until both the fetch and
every waiting forward have read it. A read with no write entry of its line
takes a read-queue entry. Fills and scrubs have priority over host reads
for read entries, so the host read ready keeps at least one read entry in
reserve.

Writes
~~~~~~

A write to a line whose youngest entry is open merges into it under its
strobes with a masked RAM write. Otherwise it takes a new entry, and the
command queue records at insertion, from the coordinates, that the new
entry issues only after the older entry of the same line. A write never
issues before an older queued read of the same line. That dependency is
found in the command queue at insertion (valid reads with the same
coordinates) and cleared at the read's CAS or when the read is forwarded.

A partial write allocates its fill read (source SRC_FILL, index the write
entry) in the same cycle, so it is accepted only when a read entry is free.
The fill is forwarded from an older entry of the line if one exists. Fill
data is merged under the inverse of the entry's strobes with a masked RAM
write. The decoder cannot be stalled, so fill merges have priority over host
writes on the RAM write port, and the ordering point takes no host request
in a cycle in which a fill merge is written.

A fill that decodes ECC_UNCORR or ECC_FATAL, or that is forwarded from a
poisoned entry, sets the entry's poison flag. The flag clears once host
merges have set every strobe of the entry. While it is set, a forward from
the entry returns SLVERR with poison, and the encoder writes the line with
the poison pattern (``wbuf_enc_poison``).

Correction write-back
~~~~~~~~~~~~~~~~~~~~~

The write buffer sees every decoded line on its ``dec_wbuf`` port. A host
read (and later a scrub read) with status ECC_CORRECTED queues a write-back
(source SRC_WB) of the corrected line. A write-back never merges, and it is
dropped if any write entry of its line exists or if any write has passed
this subchannel's ordering point since the read passed it. The second
condition is a conservative superset of a per-line check: it needs one
counter rather than a per-line history, and it drops some write-backs that
a per-line rule would keep. A fill never queues a write-back, because its
own write rewrites the corrected line.

Write-data timing
~~~~~~~~~~~~~~~~~

Let G be the cycle in which the scheduler's registered grant is valid. The
PHY port registers the slots, so the command is on ``dfi_cmd`` in cycle
C = G + 1. For a WR the cycles are:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - cycle
     - event
   * - G
     - WR granted, ``sched_wbuf_wr_pick_valid``, the entry closes to
       merging
   * - C = G + 1
     - WR on ``dfi_cmd``
   * - C + twl - 3
     - ``phy_wbuf_fetch_valid`` with the entry index, RAM read with
       absolute priority
   * - C + twl - 2
     - ``wbuf_enc_valid``, data and poison flag
   * - C + twl - 1
     - ``enc_phy_valid``, registered codewords
   * - C + twl, C + twl + 1
     - codewords 0 to 3, then 4 to 7, on ``dfi_wrdata``

This needs ``twl`` of at least 4. A merge into the entry accepted in cycle
G - 1 or earlier must finish its RAM write before the fetch in cycle
G + twl - 2. ``wbuf_cmdq_wr_ready`` of an entry is low while a merge or fill
update into it is pending and while its data is incomplete, and the
scheduler picks an entry only while its ready bit is high.

Command queue and scheduler
---------------------------

An entry of the command queue holds its coordinates, priority, source,
return tag, row-hit tag and dependencies. A bank state table holds the open
row of each of the 64 banks. At insertion an entry compares its row with the
bank state as it will be after the cycle's commands, through a same-cycle
bypass. Every ACT, PRE, RDA and WRA to a bank updates the bank state and the
row-hit tags of all entries of that bank. A 64x64 age matrix and a
same-bank matrix are written at insertion. An entry older than
``age_limit`` cycles is urgent, and so is a read that a queued write waits
on (its fill, or an older read of the same line).

The scheduler picks in two pipelined stages, built from parallel pairwise
comparisons and reduction trees with no loop over entries.

* Stage 1 finds, for every bank, the best column candidate (a row hit of
  the current direction on an open bank) and the best row candidate (ACT for
  a closed bank, PRE for an open bank with no hit of the current direction
  left, or a timeout close), by priority, urgency and age. Counting only
  hits of the current direction keeps a queued write's row hit from
  holding a bank open against a read to another row while the scheduler
  is in read mode. It also precomputes the pairwise order of
  the candidates.
* Stage 2 chooses at most one column command and at most one row command
  for the cycle among the bank candidates and the other sources, checks
  them against the timing checker's registered ready bits and registers the
  grant.

The timing counters and bank state update from the registered grant, so
the ready bits lag an issue by one cycle. For that cycle stage 2 masks what
the command just issued could forbid: any column command after a column
command, any row command to the same rank after a row command, and any
command to the same bank. The mask only blocks, so it is safe for every
programmed value, and it costs no bandwidth because every such DDR5-4800
constraint is at least two cycles. The mask also covers a bank whose
stage 1 result is stale. Stage 2 never issues a row and a column command to
the same bank, or a rank-wide row command and a column command to the same
rank, in one cycle.

The row-command sources of stage 2, highest first, are:

#. the init sequencer;
#. power-down and self-refresh exit;
#. forced refresh;
#. forced RFM;
#. urgent queue entries;
#. row-hammer victim refreshes;
#. queue entries;
#. pulled-in refresh;
#. power-down and self-refresh entry.

A source's grant pulses in the cycle G in which its command is in the
registered grant. A source that needs banks closed (refresh, RFM, victim
refresh, power-down and self-refresh entry) first locks them, and stage 1
then offers only PRE for the locked banks until the command has issued.
Power-down and self-refresh entry are blocked while the rank has a pending
refresh, RFM, victim refresh or bank lock.

A write counts toward the watermarks, the batch length and a quiesce drain
only when it can issue, that is when its data is complete and it has no read
dependency. The scheduler enters write mode when the count reaches
``wm_high``, or when no read is pending and such writes are. It leaves write
mode when the count falls to ``wm_low``, when no write can issue, or when an
urgent read is waiting. Within a mode it stays for at least ``batch_min``
column commands while candidates of that direction exist. A quiesce drains
every write. Ending a write batch on the rank that the next reads do not use
hides most of the write-to-read turnaround.

The open policy closes a bank on a conflict. The closed policy issues RDA or
WRA when no other hit to the row is queued. The timeout policy closes an
open bank that has had no queued hit of the current direction for
``page_timeout`` cycles.

Timing checker
--------------

The timing checker keeps down-counters per bank (tRCD, tRP, tRAS, tRC,
tRTP, write recovery), per bank group (tCCD_L, tCCD_L_WR, tRRD_L, tWTR_L),
per rank (tRRD_S, tCCD_S, tWTR_S, a four-deep tFAW window, tRFC, tRFCsb,
tRFM, tXP, tXS, the power-down minimum and the mode-register delays) and for
the data bus (read-to-write, write-to-read and rank-switch turnarounds).
From them it presents registered ready bits per command type, bank, bank
group and rank. Every command from every source passes it, and it refuses a
column command to a bank that is not open.

PHY port
--------

The PHY port registers the slots from the scheduler's grant, row command in
slot 0 and column command in slot 2. It times the write-data fetch as shown
above and raises ``dfi_rddata_en`` ``trl`` cycles after a RD. At every RD it
pushes the tag and coordinates into an in-order FIFO. It joins the two
halves of each returned burst and presents the line to the decoder,
registered, with the tag of the oldest outstanding read.

If read data does not arrive within ``trd_timeout`` cycles, the subchannel is
fatally failed until a core reset. ``phy_fatal`` is then high, and every
outstanding and later read is returned through the decoder path with
``phy_dec_fatal`` set, which the decoder reports as ECC_FATAL with zero
data.

Chipkill codec
--------------

The encoder computes the two check symbols of each of the eight codewords
and registers the result. For a poisoned entry it inverts both check
symbols.

The decoder has two stages. Stage 1 computes both syndromes of every
codeword and, for each codeword, the location among positions 0 to 9 that
explains them, if any. It samples the failed-device mark of the line's rank
once. Stage 2 decides for the line and corrects it. Its output is two
cycles after the PHY port's line. The decoder's inputs are held at zero
when no line is valid, which isolates the operands of the syndrome logic.

The subchannel routes each decoded line by its tag source: SRC_HOST to the
return buffer (index is the slot), SRC_FILL to the write buffer (index is
the write entry) and SRC_SCRUB to the error manager. Every decoded line
also goes to the write buffer's ``dec_wbuf`` port. Non-clean lines produce
error reports for the register file.

Registers and init
------------------

The register file serves APB4 with no wait states. A register write is a
single-cycle strobe in the completing cycle of the transfer. The strobe is
gated by the synchronized APB reset, so an APB reset blocks it at once, and
the APB interface answers every transfer with PSLVERR while the synchronized
core reset is asserted. Either reset therefore removes a write whole and
never leaves a live register with part of one.

The decoded fields leave the register file as ``mdn_cfg_t`` and the
failed-device marks as ``mdn_mark_t`` per subchannel. The 64-entry
mode-register write list is held in flops. The init sequencer reads one
entry at a time through ``init_regs_mrw_idx`` and issues its commands as the
highest-priority row source of each subchannel's scheduler. It reports
busy and done, from which the register file derives the init state.

Maintenance and power
---------------------

The refresh engine keeps a debt per rank, raised every interval and at
every self-refresh exit. It requests pulled-in refreshes at the lowest
priority above power entry and forced refreshes above every queue entry. A
PHY update is acknowledged only when no forced refresh is pending and the
debt of every rank is below its limit, so an update of up to one interval
cannot push the debt past the limit.

The row-hammer unit steps a per-bank LFSR on every ACT from a queue entry,
queues sampled rows (two per bank) and answers them with victim ACT/PRE
pairs or a same-bank RFM. Its rolling activation counters lock a bank
against further ACTs at the threshold until a forced RFM issues.

The power manager tracks per-rank idle time for power-down and self-refresh,
runs the Q-channel, and drives the clock-gate enables. It synchronizes the
inverted ``qreqn``, so the synchronizer's reset value of zero means no
request and a core reset never produces a spurious quiesce. In self-refresh the
clock gates of every unit but the power manager, the register file and the
wake-up logic are disabled.

Storage
-------

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - array
     - size
     - form
   * - write data, per subchannel
     - 32 x 512 bits
     - ``mdn_ram_1r1w`` on register-file macros with byte write enables,
       and strobes, poison and counts in flops
   * - return buffer
     - 64 x 512 bits
     - ``mdn_ram_1r1w`` on register-file macros, and response, poison
       and links in flops
   * - command queue, per subchannel
     - 64 entries
     - flops, with a 64x64 age matrix and a same-bank matrix
   * - read tag FIFO, per subchannel
     - one entry per outstanding read
     - flops
   * - mode-register write list
     - 64 x 32 bits
     - flops

On the write-data RAM the read port serves the WR data fetch with absolute
priority and forwards in the remaining cycles. The write port serves fill
merges first and then host allocations and merges.

Cycle budgets
-------------

An idle page-hit read has a budget of 14 cycles beyond ``trl`` and the PHY's
read delay, measured from the AR handshake to the first R beat. With the
rank awake the design spends 10:

.. list-table::
   :header-rows: 1
   :widths: 60 20

   * - step
     - cycles
   * - port split and address map
     - 1
   * - crossbar and ordering point
     - 1
   * - scheduler stage 1 and stage 2
     - 2
   * - PHY port slot register
     - 1
   * - capture of both halves of the burst
     - 2
   * - decoder
     - 2
   * - bypass from decoder to R
     - 1

With the rank in power-down the wake hint starts the exit in the handshake
cycle, and ``txp`` (five cycles) adds about four.

A subchannel moves one line every two cycles, 19.2 GB/s, so the channel
carries 38.4 GB/s. One column command per cycle is twice what a subchannel
can use. Random reads need one ACT per line, so closed-page operation needs
half of the row-command capacity and open-page operation all of it. The
write-to-read turnaround (about 13 cycles) and all-bank refresh (``trfc`` of
177 cycles in every 2,340) leave little margin: a one-rank 2:1 stream needs
write batches of about 28 lines or more to reach 85%, which is why the reset
watermarks are 30 and 2. Same-bank refresh is the mode for the bandwidth
figures.

Formal build
------------

The proofs use the formal-size package: two bank groups of two banks, one
or two ranks, four-entry queues and 4-bit timing counters with values up to
8. Each proof states its depth or is unbounded.

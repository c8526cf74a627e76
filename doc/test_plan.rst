Mardan-DMC test plan
====================

Mardan-DMC is verified against its interface specification by a
transaction-level reference model, a DRAM behavioral model and AXI and APB
bus-functional models, all written from the specification alone. The DRAM
model stands in for the PHY. It stores each device's bits separately so that
any device can be corrupted or killed, checks every bank and rank state rule
and every programmed timing constraint on every command, and tracks the
refresh debt and rolling activation count of every rank and bank. Expected
values come from the reference model or from an independent implementation
(the galois package for the code), never from the design.

Every simulation test runs from random initial state with assertions on,
on a fixed seed, and prints TEST PASSED only when every check has passed.
Unit tests sit in ``dv/unit`` and top-level tests in ``dv/top``. Random
tests use backpressure on every AXI ready and valid, and inject errors and
resets under traffic where the row says so. The proofs run on the
formal-size build and state their depth.

No test in this table had been written when this plan was made.

.. list-table::
   :header-rows: 1
   :widths: 22 8 40 22 8

   * - test
     - level
     - stimulus and check
     - cover points
     - origin
   * - ``regs_map``
     - unit
     - Every register's reset value, access type and reserved bits, every
       PSLVERR case, byte strobes, W1C and W1 behaviour.
     - each register read and written, each PSLVERR cause
     - interface
   * - ``regs_static_fields``
     - unit
     - Writes to every static register in CONFIG, RUNNING and DONE, and
       after a second core reset.
     - static write in each state
     - DR7
   * - ``regs_apb_reset``
     - unit
     - APB reset asserted in the setup and access phase of writes to
       multi-byte fields, then a read of every register. Core reset during
       transfers.
     - reset in each APB phase
     - e
   * - ``regs_counters_log``
     - unit
     - Event pulses on every counter with wrap, error reports from both
       subchannels in one cycle, log full, pop with push, overflow,
       interrupt set against W1C.
     - log full, simultaneous push, set and clear in one cycle
     - interface
   * - ``wbuf_merge_pick_race``
     - unit
     - Merges into an entry in cycles G-2 to G+1 of its WR pick, checked
       against a line-level model of the entry.
     - merge at each offset from the pick
     - DR1
   * - ``wbuf_fill_vs_merge``
     - unit
     - Fill lines from the decoder in the same cycle as host merges and
       allocations.
     - fill and host request in one cycle
     - b
   * - ``wbuf_forward_hold``
     - unit
     - Forwards waiting on an entry whose WR fetches first, with new writes
       ready to take the entry index.
     - fetch before forward, release blocked
     - c
   * - ``wbuf_writeback_drop``
     - unit
     - Corrected host reads whose line gets a write entry, or whose
       subchannel passes any write, before the write-back arrives. Fills
       that decode corrected.
     - write-back kept, dropped by entry, dropped by passing write
     - DR2
   * - ``wbuf_poison``
     - unit
     - Uncorrectable, fatal and poisoned fills, forwards from poisoned
       entries, merges that set every strobe.
     - poison set by each cause, cleared by merges
     - DR3
   * - ``sched_insert_pre_bypass``
     - unit
     - Insertions in the cycle of a PRE, RDA or WRA to the same bank.
     - insert against each closing command
     - DR5
   * - ``sched_drain_partial``
     - unit
     - Queue filled with partial writes whose fills are still queued, with
       and without a quiesce drain.
     - write mode left with no issuable write
     - DR4
   * - ``sched_read_vs_write_hit``
     - unit
     - In read mode below the high watermark, one write hits the open row
       and a read needs another row of the same bank, in every page
       policy.
     - PRE with only write hits queued
     - a
   * - ``timing_constraints``
     - unit
     - Random command streams through the timing checker, each constraint
       checked by an independent counter model.
     - every constraint at its limit
     - interface
   * - ``ecc_galois_vectors``
     - unit
     - 10,000 seeded lines encoded by the galois package's Reed-Solomon
       encoder into a hex file in ``dv/tests/cases``, compared with the
       encoder.
     - every device and codeword position
     - requirements
   * - ``ecc_single_symbol``
     - unit
     - Single-symbol errors at all ten positions, erasure with and without
       a further error, poison pattern in every mode.
     - each position, each mode
     - requirements
   * - ``ecc_two_device``
     - unit
     - 100,000 seeded two-device faults that corrupt every beat. At least
       99.9% must be reported uncorrectable, and misses are printed.
     - detection rate
     - requirements
   * - ``top_init_sequence``
     - top
     - Init with an MRW list of every kind, one and two ranks, ZQ on and
       off. The DRAM model checks the order and spacing.
     - END before count, WAIT, both rank counts
     - interface
   * - ``top_axi_bursts``
     - top
     - INCR up to 256 beats, WRAP, FIXED, every AxSIZE, unaligned starts,
       random strobes, against the reference model.
     - each burst type and size, line coalescing
     - interface
   * - ``top_decerr_burst``
     - top
     - Bursts that cross the capacity in the middle, reads and writes.
     - DECERR line first, middle and last
     - interface
   * - ``top_wlast_mismatch``
     - top
     - Bursts with WLAST early, late and missing.
     - each mismatch kind
     - interface
   * - ``top_exclusive``
     - top
     - Exclusive reads and writes mixed with normal traffic.
     - OKAY, never EXOKAY
     - interface
   * - ``top_random_mixed``
     - top
     - Random reads and writes on both ports over a small address set, with
       backpressure, partial writes and ID reuse, against the reference
       model.
     - forward, merge, fill, same line from both ports
     - interface
   * - ``top_merge_at_pick``
     - top
     - Host writes timed to merge into a line whose WR is being picked, in
       the same and neighbouring cycles.
     - merge accepted and refused at the pick
     - DR1
   * - ``top_partial_dying_device``
     - top
     - A device corrupted under partial writes to its rank, with scrub
       running.
     - write-back dropped for a partial write
     - DR2
   * - ``top_poison_chain``
     - top
     - Two-device fault under a partial write, then a forwarded read, a
       second partial write and a full-line overwrite.
     - SLVERR on forward, poison cleared
     - DR3
   * - ``top_partial_burst_quiesce``
     - top
     - A burst of partial writes, with and without a Q-channel quiesce.
     - drain completes
     - DR4
   * - ``top_refresh_in_powerdown``
     - top
     - Refresh falls due while the rank is in power-down and a hammer
       refresh is pending.
     - PDX for refresh, victim refresh after
     - required corner case, DR6
   * - ``top_phyupd_near_limit``
     - top
     - PHY update requests with the refresh debt at and below its limit.
     - ack withheld, ack given
     - DR6
   * - ``top_quiesce_rank_pd``
     - top
     - Q-channel quiesce with a rank in power-down and refresh debt.
     - QACCEPTn after wake and refresh
     - DR6
   * - ``top_quiesce_low_wm``
     - top
     - Q-channel quiesce with writes below the low watermark, and quiesce
       before init and after a fatal failure.
     - accept, deny
     - required corner case
   * - ``top_read_drained_line``
     - top
     - Reads that hit a line whose WR is being drained, before and after
       the fetch.
     - forward held past the fetch
     - required corner case, c
   * - ``top_mark_mid_read``
     - top
     - A failed-device mark written while reads to that rank are in the
       decoder.
     - lines decoded on each side of the switch
     - required corner case
   * - ``top_same_id_split``
     - top
     - Same-ID read bursts split across both subchannels, with one
       subchannel delayed by refresh so lines complete out of order.
     - out-of-order completion, in-order return
     - required corner case
   * - ``top_read_blocked_by_write_hit``
     - top
     - A read to a bank held open by a queued write's row hit, in read mode.
     - read completes within the age limit
     - a
   * - ``top_sr_reentry``
     - top
     - Self-refresh exit followed at once by idle time long enough to
       re-enter.
     - refresh between exit and entry
     - d
   * - ``top_reset_core``
     - top
     - Core reset in mid-traffic, then AXI and APB access in the first
       cycle after it.
     - READY low until DONE, APB in CONFIG
     - requirements, e
   * - ``top_reset_apb``
     - top
     - APB reset alone in mid-traffic and mid-write, then an APB access in
       the first cycle after it.
     - traffic unaffected, write whole or absent
     - requirements, e
   * - ``top_rd_timeout``
     - top
     - The DRAM model withholds a read burst.
     - fatal interrupt, SLVERR with zero data, QDENY
     - limit
   * - ``top_device_death``
     - top
     - Stuck-at, random and whole-device corruption of one device under
       random mixed traffic. Every read must match, the device must be
       marked, and erasure mode must take over with reads in flight.
     - mark by threshold, erasure with reads in flight
     - requirements
   * - ``top_return_in_phase``
     - top
     - Random reads with both subchannels returning lines in the same
       cycles.
     - both holding registers full
     - DR11
   * - ``top_latency``
     - top
     - Idle page-hit reads with the rank awake and in power-down.
     - 14-cycle budget met in both
     - requirements, DR9
   * - ``top_bw_sequential``
     - top
     - 2:1 sequential read and write stream in both refresh modes, to reach
       85% data-bus utilization.
     - utilization reported
     - requirements, DR10
   * - ``top_bw_random``
     - top
     - Random reads over both ranks in both refresh modes, to reach 90% of
       the bound.
     - utilization reported
     - requirements, DR10
   * - ``top_night_idle``
     - top
     - Trace at 10% load, with power-down for 90% of idle gaps longer than
       the threshold.
     - residency reported per rank
     - requirements
   * - ``top_sr_toggle``
     - top
     - 100,000 cycles in self-refresh under toggle coverage, with under 5% of
       flop bits toggling.
     - toggle fraction
     - requirements
   * - ``top_hammer``
     - top
     - Double-sided and many-sided patterns on fixed seeds in every
       response mode. The sampled rate must be within 2% over one million
       ACTs, and an RFM must be forced at the threshold.
     - each response, forced RFM
     - requirements
   * - command timing proof
     - formal
     - No issued command breaks a programmed constraint, with the one-cycle
       mask.
     - depth stated
     - requirements, DR5, DR8
   * - refresh debt proof
     - formal
     - The refresh debt never exceeds its limit.
     - depth stated
     - requirements, DR6
   * - rolling count proof
     - formal
     - No rolling count passes the threshold without an RFM.
     - depth stated
     - requirements
   * - same-ID order proof
     - formal
     - Same-ID AXI read order holds in the return buffer.
     - depth stated
     - requirements
   * - drain progress proof
     - formal
     - The write drain makes progress within a bound.
     - depth stated
     - requirements, DR4
   * - codec proof
     - formal
     - The codec corrects every single-symbol error at all ten positions.
     - unbounded
     - requirements
   * - ordering model
     - model
     - The ordering point's messages and its pipeline, cycle by cycle, at
       the smallest size at which requests collide: ownership, data, order
       and deadlock.
     - each counterexample becomes a test
     - DR1, DR2

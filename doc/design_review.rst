Mardan-DMC design review
========================

The architecture plan was reviewed before design work by reviewers who had
no part in it and who worked from the requirements and the plan alone. They
ran concrete cases through it step by step, recomputed its budgets and
reported only faults they could show with a failing case. Each finding is
fixed in the architecture, and each has a test or run that covers it. A
second reading of the plan found five further cases, listed after the first
eleven. Each row names the tests and runs that cover it, or says why none
exists yet.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 28 20

   * - id
     - failing case
     - severity
     - fix, or reason for none
     - covering test or run
   * - DR1
     - A WR is picked for entry E, and a host write to the same line then
       merges into E before E's data fetch. The fetch sends the old data, E
       is released, and the merge lands in a sent or reused entry, so an
       acknowledged write is lost.
     - data corruption
     - E closes to merging in the cycle its WR is picked. A merge accepted
       before that finishes its RAM write before the fetch, and the
       scheduler does not pick an entry with a merge or fill update
       pending.
     - ``wbuf_dr1`` (merges at every offset from the pick, with one and two
       fills), ``make model`` (both ordering models)
   * - DR2
     - A partial write W and its fill F pass in one cycle. F decodes
       corrected, so a write-back of the old line is queued. The rule on
       writes passing after the read does not catch W, which passed in the
       same cycle, and the write-back merges over W's bytes.
     - data corruption
     - A fill never queues a write-back. A write-back never merges and is
       dropped if a write entry of its line exists or if any write has
       passed the ordering point since its read. Scrub reads that find a
       write entry are skipped.
     - ``wbuf_dr2``, ``wbuf_wb_collide``, ``make model`` (message model)
   * - DR3
     - A partial write's fill is uncorrectable. A later read forwarded from
       the entry returns the garbage with OKAY, or a later partial write
       fills from the entry and stores the garbage with valid check symbols.
     - silent data corruption
     - Each write entry has a poison flag, set by an uncorrectable, fatal or
       poisoned fill and cleared when host writes have set every strobe. A
       forward from a poisoned entry returns SLVERR with poison, and the
       line is written with inverted check symbols.
     - ``wbuf_dr3``, ``top_poison_chain``
   * - DR4
     - Partial writes fill the write queue to the high watermark while their
       fills wait in the read queue. Write mode drains the complete writes
       and then idles, because the count never falls to the low watermark.
       Under a quiesce this is a hang.
     - hang
     - Only writes that can issue count toward the watermarks, the batch
       and the drain. A read that a queued write waits on is urgent at
       once, and write mode is left when no write can issue.
     - ``sched_dr4``. The drain progress proof in ``dv/formal`` is
       undecided, and the top-level quiesce test waits for the power
       manager.
   * - DR5
     - A PRE to bank X issues in the cycle a read to the old row is
       inserted. The read takes a row hit from the stale bank state and a
       RD goes to a precharged bank. RDA and WRA also close a bank without
       updating the tags.
     - data corruption or hang
     - Insertion uses the bank state after the cycle's commands. RDA and
       WRA update state and tags like PRE. Column candidates need an open
       bank, and the timing checker refuses a column command to a closed
       bank.
     - ``sched_dr5``, the DRAM model's bank checks in every top test, the
       command timing proof (timing checker unbounded, scheduler with
       timing checker and PHY port to depth 12)
   * - DR6
     - A forced refresh falls due in power-down, and power-down entry, ranked
       above refresh, wins again after every wake until the debt passes its
       limit. A PHY update granted ahead of a forced refresh does the same,
       and a rank left in power-down with debt blocks self-refresh, so a
       quiesce never completes.
     - refresh violation, hang
     - Exits rank first and entries last. Entry is blocked while the rank
       has pending maintenance, and commands restart the idle timer. A
       pending self-refresh entry raises pull-in and may wake a rank. A PHY
       update is acknowledged only with no forced refresh pending and the
       debt below its limit.
     - Not yet written, because the refresh engine and power manager are
       not built.
   * - DR7
     - The rank count is raised from one to two while the ranks are in
       self-refresh. Rank 1 never ran init or entered self-refresh, yet it
       gets traffic.
     - protocol violation, data corruption
     - Static fields are writable only in the CONFIG state after a core
       reset. Any other write to them returns PSLVERR and changes nothing.
     - ``regs_map`` (static writes before, during and after init),
       ``top_init_sequence``
   * - DR8
     - Stage 2 picks among 64 bank candidates and feeds the counters that
       decide readiness in the next cycle, about 1.7 to 1.9 ns against the
       1.667 ns clock.
     - timing miss
     - The grant is registered and the counters update from it. A one-cycle
       mask blocks the just-issued command's bank, rank (row commands) and
       bus (column commands). Stage 1 precomputes the pairwise order.
     - The command timing proof with the mask. ``make synth`` has not been
       run on the subchannel yet.
   * - DR9
     - An idle read to a rank in power-down starts PDX only when the queue
       sees it, and ``txp`` takes the latency to 15 or 16 cycles against 14.
       The R pick over 64 slots and a RAM read do not fit one cycle.
     - requirement miss
     - A wake hint from the address map in the handshake cycle, and a
       decoder-to-R bypass for a line that heads its ID while R is idle. The
       awake budget is 10 cycles.
     - ``top_latency`` (awake only, power-down waits for the power
       manager)
   * - DR10
     - With all-bank refresh (about 8.7% of the bus) and a 13-cycle
       write-to-read turnaround, a one-rank 2:1 stream reaches 85% only with
       write batches near 32. Random reads lose about 19% when a refreshing
       subchannel stalls the shared return buffer.
     - requirement miss
     - Firmware pads only column-to-row constraints. The watermarks allow
       batches of 28 or more, and batches end on the rank the next reads do
       not use. Both refresh modes are reported, same-bank refresh for the
       bandwidth figures.
     - ``top_bw_sequential``. It cannot yet run with refresh, because the
       refresh engine is not built, and the random-read bandwidth test is
       not written.
   * - DR11
     - Both decoders finish a line in the same cycle, and the return buffer
       has one write port. The PHY cannot be stalled, so a line is lost.
     - data loss
     - A one-line holding register per subchannel with alternating
       priority. Forwarded lines use free cycles only.
     - ``host_basic`` (both decoders in one cycle), the same-ID order proof
       (depth 10)
   * - limit
     - The PHY drops a read burst. Tags are matched by order, so every
       following line goes to the wrong read, and only the timeout of the
       last read catches it.
     - data corruption on a PHY fault
     - None. A dropped burst cannot be told from a late one without a tag
       on the PHY interface, so the PHY contract requires every burst in
       order. Listed as a known limit.
     - ``phy_timeout`` checks the timeout path only
   * - a
     - In read mode below the high watermark, a queued write that hits the
       open row of a bank keeps the bank open. A read to another row of
       that bank never gets its PRE, because the bank still has a hit, and
       write mode is never entered while reads are pending.
     - hang
     - A bank counts as having hits left only for hits of the current
       direction, so stage 1 offers the PRE. The timeout policy counts hits
       the same way.
     - ``sched_review``
   * - b
     - A fill returns from the decoder, which cannot be stalled, in a cycle
       in which a host merge holds the write-data RAM's write port. The fill
       data is lost and the entry never completes, or completes with stale
       bytes.
     - data corruption, hang
     - Fill merges have priority on the RAM write port, and the ordering
       point takes no host request in those cycles.
     - ``wbuf_review``, ``wbuf_dr1``
   * - c
     - A read waits to be forwarded from entry E. E's WR issues and fetches,
       E is released and reused by a new write, and the forward then reads
       the new write's data.
     - data corruption
     - An entry stays allocated until both its fetch and every waiting
       forward, fills included, have read it.
     - ``wbuf_review``, ``wbuf_model``, ``top_read_drained_line``
   * - d
     - A rank leaves self-refresh and soon goes idle again. Its refresh timer
       was stopped, so its debt is still zero, and it re-enters self-refresh
       without the refresh that DDR5 requires after an exit.
     - refresh violation
     - Every self-refresh exit adds one interval to the rank's debt. Entry
       needs zero debt, so a refresh of all banks always follows an exit
       before the next entry.
     - Not yet written, because the power manager is not built. The DRAM
       model adds one interval to the debt at every exit (``env_dram``).
   * - e
     - An APB reset asserted during a register write leaves a multi-bit
       field partly written, or a core reset during an APB transfer lets the
       write reach a register that is leaving reset. A live register then
       holds a value that nobody wrote.
     - configuration corruption
     - A register is written only by one commit strobe from registered,
       stable address and data. Each reset's assertion reaches the other
       domain through a synchronizer that blocks the commit or the response
       first, which is why every transfer has six wait states.
     - ``regs_reset``, ``top_reset_apb``, ``top_reset_core``

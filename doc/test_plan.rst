Mardan-DMC test plan
====================

Mardan-DMC is verified by self-checking simulation tests, SymbiYosys
proofs and rumur models of the write buffer's ordering rules. The
top-level tests run the whole controller against a transaction-level
reference model, one DFI and DRAM behavioural model per subchannel, and
AXI and APB bus-functional models, all in ``dv/env``. The DRAM model
stores each device's bits separately, so any device can be given stuck-at
bits, random flips or garbage. It checks every bank and rank state rule
and every programmed timing constraint on every command, and it tracks the
refresh debt of every rank, adding one interval at each self-refresh exit.
The reference model settles the order of writes as the interface
specification allows, and where two writes stay unordered it accepts
either value. Expected values come from these models, from a unit
testbench's own model, or from an independent implementation (the galois
package for the code), never from the design.

A simulation test is a directory under ``dv/unit`` or ``dv/top`` that
holds a ``test.f`` and optionally a ``plusargs`` file, and ``make test``
runs every one of them. Each test runs from random initial state with
assertions on and a fixed seed, has a cycle watchdog, and prints TEST
PASSED only when every check has passed. Tests that share a testbench
differ in their plusargs or defines, which the table names where they
matter. The
proofs in ``dv/formal`` run with ``make formal`` and the models in
``dv/model`` with ``make model``. Results are kept in the README.

Shared testbenches
------------------

The scheduler tests share ``dv/unit/sched_common``. It holds the command
queue and scheduler of one subchannel, a model of the ordering point, a
DRAM model that checks bank state and timing and supplies the ready bits,
a refresh stand-in that locks a rank and asks for a forced REFab, a power
stand-in that puts rank 1 into power-down when it is idle, and random PHY
update requests. Every scheduler test checks that each WR belongs to a
queued, ready write entry and keeps same-line order, that no command
issues to a locked bank, to a rank in power-down or while a PHY update is
acknowledged, that no update is acknowledged with a forced refresh
pending, that no entry waits longer than a latency bound, and that the
open policy issues no auto-precharge.

The write-buffer tests share ``dv/unit/wbuf_common``. It holds one write
buffer with its bound checker, a command queue and scheduler model, a DRAM
line store that returns lines after a random latency, clean, corrected or
uncorrectable, and a reference that is updated in ordering-point order.
Every write-buffer test checks each insertion, merge, forward and fill
against the expected entry content, that no entry is reused while live,
that no read goes to DRAM while its line has a live entry, that a
write-back carries current data and never takes a live entry, and the
data and poison of every forward and every line written. At the end the
DRAM contents are compared with the reference.

The ECC decoder tests share ``mdn_ecc_dec_tb`` and the reference
decoder in ``mdn_ecc_tb_pkg``. The PHY
port tests share ``mdn_phy_tb``, and the host tests share the host
testbench in ``dv/unit/host_basic``. The top-level tests share
``mdn_tb_harness``. It brings the controller up through the init sequence
with two ranks, a mode-register list with WAIT, MPC and END entries, and
ZQ calibration, and at the end waits until the controller is quiet and
checks the reference model. The refresh engine is not built, so each
top-level test is kept short enough to finish inside the refresh
postponement limit that the DRAM model enforces.

Tests
-----

The origin column names the source of each test: the interface
specification (interface), the architecture (architecture), an acceptance
test, proof or reset rule of the requirements (requirements), one of the
five corner cases that the requirements name for the directed testbench
(required corner case), a finding of the design review (DR1 to DR11, the
tag-by-order limit as limit, and cases a to e), or the verification
models themselves (environment). A cover point marked required is counted
by the testbench, which fails when it is not reached. The other cover
points are aims of the stimulus and are not measured, because coverage
collection is not set up. A row marked planned names a test that does not
exist yet and gives the reason.

.. list-table::
   :header-rows: 1
   :widths: 14 7 29 28 14 8

   * - test
     - level
     - stimulus
     - checks
     - cover points
     - origin
   * - ``common_ram``
     - unit
     - Random byte-masked writes and reads of ``mdn_ram_1r1w`` at four
       shapes (16 by 64, 32 by 512, 64 by 512 and 100 by 72 bits), after
       every word has been written once.
     - Read data matches a word model. A read of the address being written
       returns the old data.
     - read during write, partial byte enables
     - architecture
   * - ``common_sync``
     - unit
     - Directed edges on ``mdn_reset_sync``, ``mdn_sync`` and
       ``mdn_clock_gate``.
     - Reset assertion is immediate and release takes two clock edges. The
       synchronizer delays by two flops. A gate enable changed while the
       clock is high takes effect from the next edge.
     - each wrapper
     - architecture
   * - ``ecc_enc``
     - unit
     - The 10,000 codewords (1,250 lines) in
       ``dv/tests/cases/rs_vectors.hex``, written by
       ``scripts/gen_rs_vectors.py`` with the galois package's
       Reed-Solomon encoder, with idle gaps and the poison input on about
       a quarter of the lines.
     - Every codeword equals the galois codeword one cycle after its line.
       Poisoned lines carry inverted check symbols.
     - clean and poisoned lines, back-to-back lines
     - requirements
   * - ``ecc_dec_single``
     - unit
     - Single-symbol errors on each of the ten devices in one, several and
       all eight codewords, in OFF, DETECT and CORRECT modes. Clean and
       fatal lines in every mode. 2,000 lines with single errors on two
       devices in different codewords. The mark changes at random once
       stage 1 has sampled it.
     - Status, device, codeword, data and tag match the reference decoder
       two cycles after each line. Errors whose locations disagree across
       codewords are uncorrectable.
     - each device, each mode, location disagreement
     - requirements
   * - ``ecc_dec_erasure``
     - unit
     - A marked device in each position, corrupted in some or all
       codewords, alone, with one further error on another device, and
       with the mark on the other rank only. The poison pattern in every
       mode under every mark. The mark changes at random once stage 1 has
       sampled it.
     - An erasure alone is corrected, and an erasure with a further error
       is uncorrectable. The unmarked rank decodes normally. The poison
       pattern is uncorrectable in DETECT and CORRECT modes. All results
       match the reference decoder.
     - each marked device, further error, mark changed mid-decode
     - requirements, required corner case
   * - ``ecc_dec_twodev``
     - unit
     - 100,000 seeded lines with two devices corrupted in every codeword,
       in CORRECT mode, one line per cycle.
     - At least 99.9% are reported uncorrectable. Each miss is printed with
       its two devices.
     - detection rate
     - requirements
   * - ``ecc_loop``
     - unit
     - 50,000 random lines through the encoder and decoder with an error of
       random value on one device in a random set of codewords, a mark
       that changes every cycle, and a core reset halfway.
     - A bound checker kept with the codec proof compares the status,
       data, device and codeword of every decoded line with the line
       written and the error injected.
     - mix of corrected and uncorrectable lines (required)
     - requirements
   * - ``host_basic``
     - unit
     - 1,500 random legal bursts per port (INCR up to 256 beats, WRAP,
       FIXED, every AxSIZE, unaligned starts, random strobes, exclusive
       accesses, random QoS, four IDs) over addresses that include the
       capacity limit, and a WLAST error in about one write burst in 30.
       A subchannel model completes lines out of order, sometimes on both
       subchannels in one cycle. One core reset in mid-traffic with AR and
       AW valid in the first cycle after it, and a periodic hold from the
       power side.
     - Data, BID, BRESP, RID, RRESP, RLAST and same-ID order against the
       testbench's map and line model. No B before its lines pass the
       ordering point. The wake hint in the handshake cycle, priority from
       QoS, no return slot handed out twice, the DECERR and WLAST mismatch
       event counts, and the busy flag.
     - both decoders in one cycle, decoder-to-R bypass, forwarded line
       (all required)
     - interface, requirements, DR9, DR11
   * - ``host_stream_rd``
     - unit
     - 400 eight-line full-line read bursts from port 0 (``+stream``).
     - The ``host_basic`` checks, and at least 0.95 lines per cycle taken
       from the port and leaving the return buffer.
     - sustained read rate
     - architecture
   * - ``host_stream_wr``
     - unit
     - 400 eight-line full-line write bursts from port 0 (``+stream
       +stream_write``).
     - The ``host_basic`` checks, and at least 0.95 write lines per cycle.
     - sustained write rate
     - architecture
   * - ``regs_map``
     - unit
     - Reads of every register after reset, every undefined and unaligned
       address, writes to read-only registers, every writable field with
       full and partial strobes, reserved encodings, static writes in
       CONFIG and after DONE, the status inputs, and a core reset alone.
     - Reset values, PSLVERR with zero read data in every error case,
       access types, static fields refused after DONE while dynamic fields
       still take writes, and reset values again after the core reset. A
       register model holds the expected values.
     - each register, each PSLVERR cause, static write in CONFIG and DONE
     - interface, DR7
   * - ``regs_header``
     - unit
     - The C header ``include/mdn_regs.h``, read through DPI, against the
       register package.
     - Every register has the same name, offset and reset value in both,
       and none is missing or listed twice.
     - every register
     - interface
   * - ``regs_reset``
     - unit
     - APB reset alone at every cycle of writes to multi-byte fields while
       event counters run. Core reset alone at every cycle of reads and
       writes. A transfer during a long core reset, and a read started in
       the last reset cycle.
     - A written field holds the old or the new value, never a mix. Events
       keep counting through an APB reset. A transfer during core reset
       ends with PSLVERR within three wait states and changes nothing. The
       first access after each reset is served.
     - reset in each APB phase, old and new outcomes
     - requirements, e
   * - ``regs_status``
     - unit
     - Event pulses on every counter, protocol and fatal interrupt sources,
       error reports that fill and overflow the log, and device error
       counts up to the mark threshold. Register writes are timed to meet
       these in the same cycle.
     - Counter values, interrupt status and W1C, log order, fields, pop and
       overflow, and device marking, against a model. A source that fires
       as its bit is cleared keeps it set. A pop as a full log is pushed
       makes room. A counter write wins over an increment, and a mark from
       the error counters wins over a firmware mark write.
     - set and clear in one cycle, push to a full log with a pop, mark
       from both sides
     - interface
   * - ``init_regs``
     - unit
     - Registers and init sequencer together, programmed over APB, with
       four lists (40 random entries on two ranks, an END entry on one
       rank, no list and no ZQ calibration, a full 64-entry list) and
       random grant delays.
     - DRAM reset released at least the programmed hold after PHY init
       completes, the first command at least the programmed wait later,
       commands in list order per rank with ZQ calibration last. Static,
       list and start writes are refused while the sequence runs, and
       dynamic writes are accepted.
     - each list shape, writes while running
     - interface, DR7
   * - ``init_seq``
     - unit
     - The init sequencer alone, with a scheduler model that grants after
       random delays and a PHY model. Short and full lists, an END before
       the count, WAIT entries, an empty list, counts at and past the list
       depth, a start after DONE, a core reset in mid-sequence, and a start
       in the first cycle after it.
     - Command order, payloads, ranks and WAIT spacing against the
       expected sequence, DRAM reset timing, no request while the DRAM
       reset is asserted or after DONE, and all state cleared by a core
       reset.
     - END, WAIT, count past the depth, reset in mid-sequence
     - interface, requirements
   * - ``phy_latency``
     - unit
     - Isolated commands and back-to-back streams for every tWL and tRL
       from 4 to 16 (``+test=latency``).
     - Grants placed in slots 0 and 2 one cycle later with slots 1 and 3
       empty, the write-data fetch and DFI write data at tWL, read enables
       at tRL, read lines to the decoder in order and in their cycle with
       their tag and coordinates, and handshakes passed through one
       register.
     - each latency pair
     - interface
   * - ``phy_random``
     - unit
     - Twelve phases of random reads and writes with random latencies, PHY
       return delays and gaps inside bursts (``+test=random``).
     - The ``phy_latency`` checks.
     - gaps between burst halves
     - interface
   * - ``phy_reset``
     - unit
     - Twenty core resets at random points of a read and write stream,
       with commands from the first cycle after each (``+test=reset``).
     - Outputs idle in reset, the ``phy_latency`` checks, and every read
       of the final stream returned.
     - reset with reads in flight
     - requirements
   * - ``phy_timeout``
     - unit
     - The PHY stops returning read data, sometimes between the halves of a
       burst, with a timeout of 30 to 60 cycles, then a core reset, and at
       the end a timeout of zero (``+test=timeout``).
     - The timeout fails the port, every outstanding read reaches the
       decoder as fatal with zero data, traffic recovers after the core
       reset, and a zero timeout never fails the port. Only the timeout
       path is checked, because a dropped burst cannot be told from a late
       one without a tag on the PHY interface.
     - PHY stopped inside a burst, timeout off
     - interface, limit
   * - ``timing_directed``
     - unit
     - For each constraint, a first command and then a second one at every
       distance up to the limit, with all other timing values zero. The
       groups are bank, auto-precharge, bank-group and rank activate
       spacing with tFAW, column spacing, data bus, refresh and RFM,
       power-down and self-refresh, mode registers and ZQ, and bank state,
       followed by a reset in mid-stream.
     - Each second command is refused one cycle before its limit and
       allowed at it. A column command to a closed bank is refused. The
       reset clears the bank state and every counter.
     - every constraint at its limit
     - interface, DR5
   * - ``timing_random``
     - unit
     - Twelve phases of 6,000 cycles with random timing values, set in
       reset. A scheduler stand-in picks commands that the ready bits
       allow and keeps the one-cycle mask. A reset falls in mid-stream
       about once in 3,000 cycles (``+seed=11``).
     - No issued command breaks a rule of the independent command checker
       ``dv/common/mdn_cmd_checker.sv``.
     - every command kind at least 20 times (required)
     - requirements, DR8
   * - ``timing_random_small``
     - unit
     - ``timing_random`` at the formal size (``+seed=23``).
     - As ``timing_random``.
     - as ``timing_random``
     - requirements
   * - ``sched_random``
     - unit
     - 20,000 cycles of random reads and writes (20% of writes partial)
       with random priorities, same-cycle inserts behind ACT, PRE, RDA and
       WRA, refresh every 1,500 cycles, PHY updates and power-down of
       rank 1.
     - The shared scheduler checks, then a full drain.
     - same-cycle inserts, turnarounds, refreshes, update cycles
     - interface
   * - ``sched_random_small``
     - unit
     - ``sched_random`` at the formal size over 3 rows and 3 columns, with
       refresh every 600 cycles.
     - As ``sched_random``.
     - as ``sched_random``
     - requirements
   * - ``sched_reset``
     - unit
     - ``sched_random`` with three core resets at random points, and a read
       and a partial write presented in the first cycle after each.
     - As ``sched_random``.
     - reset under traffic
     - requirements
   * - ``sched_timing``
     - unit
     - ``sched_random`` with the timing checker RTL in place of the
       testbench's ready bits.
     - As ``sched_random``, with the DRAM model checking every command.
     - as ``sched_random``
     - interface, DR8
   * - ``sched_aging``
     - unit
     - An age limit of 200 cycles and a stream of high-priority row hits to
       one bank, then a low-priority read to another bank, one to another
       row of the streamed bank, and a write below the watermark.
     - Each read is served within 500 cycles and the write within 800.
     - starved read in each bank relation, starved write
     - interface
   * - ``sched_page``
     - unit
     - Traffic under the open, closed and timeout (60 cycles) policies,
       then a policy switch every 300 cycles under traffic.
     - Open leaves banks open when idle. Closed issues RDA and WRA and
       leaves no bank open. Timeout keeps banks open 20 cycles after the
       traffic and closes every bank within 140.
     - each policy, switch at run time
     - interface
   * - ``sched_quiesce``
     - unit
     - Three writes below the low watermark, one of them partial, behind a
       read stream, then a quiesce request.
     - No write issues without cause for 1,000 cycles. Each write is
       served within 300 cycles of the quiesce, and the queue empties.
     - quiesce with writes below the low watermark
     - required corner case
   * - ``sched_dr4``
     - unit
     - Only partial writes, with watermarks at 16 and 4 entries and 30%
       reads, then writes alone and a quiesce with their fills still
       queued.
     - The shared checks, and the queue empties after the quiesce.
     - write mode with no issuable write
     - DR4
   * - ``sched_dr5``
     - unit
     - Read inserts in the cycle of every PRE, ACT, RDA and WRA, over 2
       banks, 3 rows and 4 columns in each page policy, then 10,000 cycles
       of traffic with refresh.
     - The shared checks, with the DRAM model refusing a column command to
       a closed bank.
     - insert behind PRE, behind ACT and behind auto-precharge (all
       required)
     - DR5
   * - ``sched_review``
     - unit
     - Row X open under the open policy and below the high watermark, then
       a write hit to X and a younger read to row Y of the same bank,
       first alone and then with a read stream to another bank and refresh
       every 400 cycles.
     - The read is served within 200 cycles alone and within 300 with
       traffic, and the write is served by aging within 2,000.
     - PRE with only write hits queued
     - a
   * - ``sched_perf``
     - unit
     - Sequential reads under the open policy for 5,000 cycles after 500
       cycles of warm-up, without refresh.
     - Column commands per cycle, reported as a share of the data bus.
     - none
     - requirements, DR10
   * - ``sched_perf_rand``
     - unit
     - Random reads over 4,096 rows and every column under the closed
       policy, without refresh.
     - Activates per cycle, reported against the bound set by tRRD_S and
       tFAW.
     - none
     - requirements, DR10
   * - ``sched_timing_perf``
     - unit
     - ``sched_perf_rand`` with the timing checker RTL in place of the
       testbench's ready bits.
     - As ``sched_perf_rand``.
     - none
     - requirements, DR10
   * - ``wbuf_dr1``
     - unit
     - Merges into an entry at every offset from two cycles before to two
       cycles after a forced WR pick, with one fill or two back-to-back
       fills released at five offsets around the pick.
     - The shared write-buffer checks.
     - merge pending at the pick, merge held by a fill, write in the pick
       cycle, held line written ahead of a waiting fill (all required)
     - DR1, b
   * - ``wbuf_dr2``
     - unit
     - Corrected fills. Corrected host reads followed by a partial write to
       the same line, by a write to another line, and by a write that
       passes and retires before the line returns. A corrected read with
       no write in between, and reads that find its write-back entry.
     - No write-back from a fill. The write-back is dropped in each write
       case, and is queued once with the read line otherwise. Reads are
       forwarded from the write-back entry.
     - write-back kept, dropped by a same-line write, dropped by another
       write
     - DR2
   * - ``wbuf_dr3``
     - unit
     - An uncorrectable fill of a partial write, forwards from the entry, a
       merge that leaves strobes clear, a partial write that fills from the
       picked entry, a full overwrite, and a poisoned DRAM line cleared by
       merges that set every strobe.
     - Forwards are poisoned while the entry is and clean after the
       overwrite, and each line is written with its poison flag.
     - poison set by a fill and by a fill from an entry, kept by a partial
       merge, cleared by overwrite and by merges
     - DR3
   * - ``wbuf_review``
     - unit
     - Fills that take the write port while host writes to the same lines
       stream, and a forward that gets the read port late while other
       entries turn over, also with a partial write that fills from an
       incomplete entry.
     - The shared write-buffer checks.
     - host write stalled by a fill, forward held past the fetch (both
       required)
     - b, c
   * - ``wbuf_model``
     - unit
     - The ordering models' counterexamples. The youngest entry retires
       while an older entry of its line waits for a forward, and the
       line's entry index comes back while the older entry is held.
     - The shared write-buffer checks.
     - read passes over an older entry (required)
     - c, DR1, DR2
   * - ``wbuf_random``
     - unit
     - Eight phases of random traffic on two lines or on every line, with
       random request, write, pick and CAS rates, sink backpressure, up to
       20% uncorrectable and 40% corrected returns, random latencies and
       decoder gaps.
     - The shared write-buffer checks.
     - forwards, merges, fills, write-backs, poisoned forwards (counted)
     - interface
   * - ``wbuf_reset``
     - unit
     - ``wbuf_random`` with a core reset every other phase and an access in
       the first cycle after each.
     - The shared write-buffer checks.
     - reset under traffic
     - requirements
   * - ``wbuf_small``
     - unit
     - ``wbuf_reset`` at the formal size.
     - The shared write-buffer checks.
     - as ``wbuf_reset``
     - requirements
   * - ``wbuf_wb_collide``
     - unit
     - 24 rounds in which a corrected read's write-back is queued while one
       to three fills hold the write port and host reads keep arriving,
       with the lines returned in order or shuffled.
     - The shared write-buffer checks.
     - write-back queued with the write port busy, host read in the wait
       (each at least six times, required)
     - DR2
   * - ``env_axi``
     - top
     - The AXI bus-functional models and the reference model against a
       behavioural memory slave. Every burst type and size, bursts across
       the capacity, and 3,000 random bursts on six lines from both ports.
     - Data and responses match, DECERR is seen, and a corrupted read byte
       and a wrong BRESP are both caught.
     - unsettled write order (required)
     - environment
   * - ``env_dram``
     - top
     - The PHY and DRAM models driven by a scripted controller, with a
       legal sequence at the programmed limits and then one broken rule of
       each kind.
     - Read data matches. Each check fires, among them bank state, tRCD,
       tRAS, tFAW, slot placement, refresh with banks open, missing write
       data or read enable, refresh postponed past the limit, tRP after
       auto-precharge, a command during a PHY update, init order and WAIT
       spacing, and a command during DRAM reset.
     - each model check
     - environment
   * - ``top_init_sequence``
     - top
     - Init with two ranks, ZQ calibration and a list with a WAIT, an MPC
       and an END followed by another entry. Then a core reset and one
       rank, no ZQ and a list that runs to its count, and then an empty
       list with ZQ only. A write and a read after each init.
     - The DRAM model checks the order, payloads and WAIT spacing. Static
       fields and INIT_CTRL are refused after DONE, and INIT_STATUS shows
       CONFIG after the core reset.
     - END before the count, WAIT, both rank counts
     - interface, DR7
   * - ``top_axi_bursts``
     - top
     - Every AxSIZE with INCR, WRAP and FIXED bursts, unaligned starts and
       random strobes, some outside the beat's lanes, written on one port
       and read back on the other. INCR bursts of 256 full beats and 64
       narrow beats. An exclusive write and read.
     - Data and responses against the reference model, and OKAY for the
       exclusive accesses.
     - each burst type and size, line coalescing, exclusive access
     - interface
   * - ``top_decerr_burst``
     - top
     - Four-line bursts starting three, two, one and zero lines below the
       capacity, a narrow INCR burst across it, and WRAP and FIXED bursts
       above it, as writes and then reads.
     - DECERR on exactly the lines above the capacity, and at least ten
       DECERR beats.
     - out-of-range lines last and all
     - interface
   * - ``top_random_mixed``
     - top
     - Both ports on one line in the same cycles, read after write on one
       and on both ports, back-to-back partial writes to one line, partial
       writes that need fills, then 1,200 random bursts over 16 lines with
       backpressure, partial writes, random QoS and ID reuse.
     - Data and responses against the reference model, and every command
       against the DRAM model.
     - forward, merge, fill, one line from both ports
     - interface
   * - ``top_read_drained_line``
     - top
     - Writes that an idle controller drains at once, each followed 0 to
       39 cycles after its B by a read of the line from the other port,
       then the same with a second write to the line behind the read.
     - Data against the reference model.
     - read before the pick, between pick and fetch, and after the release
     - required corner case, c
   * - ``top_same_id_split``
     - top
     - Subchannel 0 returns data 24 cycles late and lines alternate between
       subchannels. Eight-line same-ID bursts with another ID between
       them, 16 single-line reads of one ID starting on the slow
       subchannel, and both ports using the same ID values.
     - Same-ID R order and data against the reference model.
     - lines complete out of order, return in order
     - required corner case
   * - ``top_poison_chain``
     - top
     - Two devices corrupted on eight lines, then a partial write to one of
       them, a forwarded read, a second partial write and read, the faults
       removed, and a full-line write.
     - Uncorrectable reads answer SLVERR. The line holds the poison pattern
       in the DRAM after the faults are removed, and the full-line write
       clears it. Every read is checked against the reference model.
     - SLVERR on a forward, poison cleared
     - DR3
   * - ``top_device_death``
     - top
     - Mixed traffic on 48 lines of one rank while device 6 gets stuck-at
       bits, then random flips, then garbage on the whole device. Scrub is
       off.
     - Every read against the reference model. MARK shows device 6 marked
       by the error threshold, and erasure decoding takes over with reads
       in flight.
     - mark by threshold, switch with reads in flight
     - requirements, required corner case
   * - ``top_reset_core``
     - top
     - Three rounds of a core reset with traffic in flight, an APB transfer
       during the reset, AXI requests waiting in the first cycle after it,
       APB reads from that cycle on, then init and traffic.
     - The APB transfer during reset ends with PSLVERR, reads after it see
       CONFIG, and the traffic after the new init matches the reference
       model.
     - reset under traffic, first cycle after reset
     - requirements, e
   * - ``top_reset_apb``
     - top
     - Six rounds of an APB reset in the setup or access phase of a
       SCHED_AGE write while AXI traffic runs, and an APB read presented
       during the reset.
     - The abandoned write takes effect whole or not at all, the read
       completes after the reset with PREADY low until then, INIT_STATUS
       stays DONE, and the traffic matches the reference model.
     - reset in each APB phase
     - requirements, e
   * - ``top_latency``
     - top
     - Idle page-hit reads on both subchannels and ranks with the rank
       awake, then with power-down enabled.
     - At most 14 cycles beyond tRL and the PHY delay in both cases. The
       power-down half needs the power manager, which is not built.
     - awake, from power-down
     - requirements, DR9
   * - ``top_bw_sequential``
     - top
     - A 2:1 sequential read and write stream on each port and its
       subchannel, set up once with same-bank and once with all-bank
       refresh, measured over 4,000 cycles after 1,500 cycles of warm-up.
     - At least 85% data-bus utilization on each subchannel. Refresh is not
       part of the figure, because the refresh engine is not built.
     - both refresh modes
     - requirements, DR10
   * - ``top_bw_random`` (planned)
     - top
     - Random reads over both ranks in both refresh modes. Planned because
       the figure must include refresh and the refresh engine is not
       built. ``sched_perf_rand`` measures one scheduler against the bound
       until then.
     - At least 90% of the bound computed from the programmed activate
       spacing and four-activate window.
     - both refresh modes
     - requirements, DR10
   * - ``top_partial_dying_device`` (planned)
     - top
     - A device corrupted under partial writes to its rank with scrub
       running. Planned because the scrub and error manager is not built.
     - Data against the reference model, no stale write-back.
     - write-back dropped for a partial write
     - DR2
   * - ``top_partial_burst_quiesce`` (planned)
     - top
     - A burst of partial writes, with and without a Q-channel quiesce.
       Planned because the power manager is not built.
     - The drain completes and QACCEPTn follows.
     - drain under quiesce
     - DR4
   * - ``top_refresh_in_powerdown`` (planned)
     - top
     - Refresh falls due while the rank is in power-down and a hammer
       refresh is pending. Planned because the refresh engine, row-hammer
       unit and power manager are not built.
     - PDX for the refresh, the victim refresh after it, and the debt
       inside its limit.
     - PDX for refresh, victim refresh after
     - required corner case, DR6
   * - ``top_phyupd_near_limit`` (planned)
     - top
     - PHY update requests with the refresh debt at and below its limit.
       Planned because the refresh engine is not built. ``sched_random``
       checks the acknowledge against a forced refresh from its stand-in.
     - The acknowledge is withheld at the limit and given below it.
     - ack withheld, ack given
     - DR6
   * - ``top_quiesce_rank_pd`` (planned)
     - top
     - Q-channel quiesce with a rank in power-down and refresh debt.
       Planned because the power manager and refresh engine are not built.
     - QACCEPTn after the wake and the refresh.
     - quiesce from power-down
     - DR6
   * - ``top_quiesce_low_wm`` (planned)
     - top
     - Q-channel quiesce with writes below the low watermark, before init
       and after a fatal failure. Planned because the power manager is not
       built. ``sched_quiesce`` covers the scheduler's part.
     - Accept after the drain, deny before init and after the failure.
     - accept, deny
     - required corner case
   * - ``top_sr_reentry`` (planned)
     - top
     - Self-refresh exit followed at once by idle time long enough to
       re-enter. Planned because the power manager and refresh engine are
       not built.
     - A refresh of all banks between the exit and the next entry.
     - refresh between exit and entry
     - d
   * - ``top_night_idle`` (planned)
     - top
     - A trace at 10% load. Planned because the power manager is not
       built.
     - Each rank in power-down for at least 90% of the idle gaps longer
       than its threshold, and self-refresh entered only with empty queues
       and no refresh debt.
     - residency per rank
     - requirements
   * - ``top_sr_toggle`` (planned)
     - top
     - 100,000 cycles in self-refresh under Verilator toggle coverage.
       Planned because the power manager is not built and coverage
       collection is not set up.
     - Under 5% of flop bits toggle.
     - toggle fraction
     - requirements
   * - ``top_hammer`` (planned)
     - top
     - Double-sided and many-sided patterns on fixed seeds in every
       response mode. Planned because the row-hammer unit is not built.
     - The sampled rate is within 2% of the programmed probability over
       one million activations, and an RFM is forced at the threshold.
     - each response, forced RFM
     - requirements
   * - ``cmd_timing``
     - formal
     - The timing checker with a generator that issues any command its
       ready bits and the one-cycle mask allow, timing values up to 8 held
       from reset, and reset at any cycle. A second harness adds the
       command queue, scheduler and PHY port with a free ordering point,
       free sources and a free PHY.
     - The independent command checker sees no violation. The timing
       checker alone is proved by k-induction with invariants (depth 3)
       and by PDR, and checked by BMC to depth 12. The system harness is
       checked by BMC to depth 12 on the PHY slots and the registered
       grant, with slots 1 and 3 empty.
     - tFAW, ACT after auto-precharge, REFsb, SRX and rank switch (cover
       to depth 24, system to depth 12)
     - requirements, DR5, DR8
   * - ``codec``
     - formal
     - Lemmas at full size, each by k-induction. Each encoder codeword has
       zero syndromes (depth 3). Decoder stage 1 of each codeword holds the
       error's syndromes and device for any line, any error on one device
       in any set of codewords and any mark (depth 4). Stage 2 returns the
       written data with the right status, device and codeword (depth 3).
     - Every single-symbol error at all ten positions is corrected, and a
       mark on another device makes the line uncorrectable. Unbounded.
     - none
     - requirements
   * - ``drain_progress``
     - formal
     - The command queue, scheduler and timing checker at the formal size
       with a free ordering point, configuration and timing values up to 8
       held from reset, and maintenance, power-down and PHY updates idle.
     - In write mode with an issuable write, a WR is granted within 48
       cycles. Proved by PDR, and checked by BMC to depth 60.
     - write mode waiting 8 cycles (cover to depth 24)
     - requirements, DR4
   * - ``same_id_order``
     - formal
     - The return buffer at the formal size with 8 slots, and again with
       4, with free allocation, decoded and forwarded lines that follow
       the boundary contract, and free RREADY.
     - Same-ID order per port, no slot allocated twice, distinct
       reservations for the two ports, R stable under backpressure, and a
       beat within 12 cycles while RREADY is high and a line is ready.
       Proved by PDR, and checked by BMC to depth 10 with 8 slots and 11
       with 4.
     - none
     - requirements, DR11
   * - refresh debt proof (planned)
     - formal
     - The refresh engine at the formal size. Planned because the refresh
       engine is not built.
     - The refresh debt never exceeds its limit, to a stated depth.
     - none
     - requirements, DR6
   * - rolling count proof (planned)
     - formal
     - The row-hammer unit at the formal size. Planned because the
       row-hammer unit is not built.
     - No rolling count passes the threshold without an RFM, to a stated
       depth.
     - none
     - requirements
   * - ``mdn_wbuf_msg``
     - model
     - Message-level model of the ordering rules for one line of two
       bytes, two write entries, two forward slots and two read entries,
       with uncorrectable fills. It leaves out the timing of the RAM ports
       and picks, a second line, scrub reads and core reset.
     - Read and final line data and poison against a reference line kept
       in ordering-point order, no fetch of an incomplete entry, no fill or
       forward from a released entry, one youngest entry per line,
       forward counts, and deadlock.
     - each counterexample became a test (``wbuf_model``)
     - DR1, DR2
   * - ``mdn_wbuf_cycle``
     - model
     - Cycle-level model of the write-buffer pipeline with all its tables,
       run with two lines, three entries and three requests, and again
       with one line, two entries and four requests. It leaves out the
       read-queue reserve, scrub reads, core reset, longer fetch delays and
       a write-back waiting for a free entry.
     - As ``mdn_wbuf_msg``, cycle by cycle. Each run must end within five
       minutes.
     - each counterexample became a test (``wbuf_model``)
     - DR1

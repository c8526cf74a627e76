Mardan-DMC interface
====================

Mardan-DMC is a DDR5 RDIMM memory controller for one channel of two
independent 40-bit subchannels (subchannel 0 and subchannel 1) at DDR5-4800.
Each subchannel has one or two ranks of ten x4 devices. Devices 0 to 7 carry
data and devices 8 and 9 carry the check symbols of a symbol-based RS(10,8)
chipkill code. The host sees two 512-bit AXI4 slave ports and an APB4
register port. The controller ends at a DFI-style PHY port with four decoded
command slots per cycle and 320 bits of data each way per subchannel. A
Q-channel connects it to the SoC power controller.

The controller runs on one clock at 600 MHz, a quarter of the DDR5-4800
memory clock. One controller cycle is four tCK and carries eight data beats,
so a 64-byte line is one BL16 burst that takes two cycles on its subchannel.
Each subchannel queues 32 reads and 32 writes, and a 64-line return buffer
is shared by both host ports.

Every mode is set at run time through the registers: one or two ranks, open,
closed or timeout page policy, all-bank or same-bank refresh, the row-hammer
response and the ECC mode. The build has eight bank groups of four banks per
rank.

Clocks and resets
-----------------

Every port is synchronous to ``clk`` except ``qreqn``, which is synchronized
by a two-flop synchronizer, and the two reset inputs. Both resets are active
low, asserted asynchronously and deasserted through a reset synchronizer, so
the logic behind a reset leaves reset on the second rising edge of ``clk``
at which the input is high. In this document the core is in reset while its
synchronized reset is asserted.

``rst_n`` resets the core: both AXI ports, the queues and buffers, the
scheduler and maintenance units, the PHY port and every register value.
``preset_n`` resets only the APB4 interface. The behaviour of each reset
alone is given in Reset behaviour.

Ports
-----

Clock and reset
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - port
     - dir
     - width
     - description
   * - ``clk``
     - in
     - 1
     - controller clock, 600 MHz
   * - ``rst_n``
     - in
     - 1
     - core reset, active low
   * - ``preset_n``
     - in
     - 1
     - APB interface reset, active low

AXI4 slave ports
~~~~~~~~~~~~~~~~

There are two AXI4 slave ports. Every AXI signal is an array indexed by the
port (``axi_awvalid[p]``), and the widths below are per port. There are no
AxREGION, AWUSER, WUSER or BUSER signals. AxCACHE and AxPROT are accepted
and ignored.

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - port
     - dir
     - width
     - description
   * - ``axi_awvalid``, ``axi_awready``
     - in, out
     - 1, 1
     - write address handshake
   * - ``axi_awid``
     - in
     - 8
     - write ID
   * - ``axi_awaddr``
     - in
     - 40
     - write byte address
   * - ``axi_awlen``
     - in
     - 8
     - beats minus one
   * - ``axi_awsize``
     - in
     - 3
     - bytes per beat, log2 (0 to 6)
   * - ``axi_awburst``
     - in
     - 2
     - FIXED, INCR or WRAP
   * - ``axi_awlock``
     - in
     - 1
     - exclusive access (treated as normal)
   * - ``axi_awcache``, ``axi_awprot``
     - in
     - 4, 3
     - ignored
   * - ``axi_awqos``
     - in
     - 4
     - QoS, mapped to priority by ``SCHED_QOS``
   * - ``axi_wvalid``, ``axi_wready``
     - in, out
     - 1, 1
     - write data handshake
   * - ``axi_wdata``
     - in
     - 512
     - write data, byte lane i is line byte i
   * - ``axi_wstrb``
     - in
     - 64
     - write strobes
   * - ``axi_wlast``
     - in
     - 1
     - last beat (checked against AWLEN, not used for framing)
   * - ``axi_bvalid``, ``axi_bready``
     - out, in
     - 1, 1
     - write response handshake
   * - ``axi_bid``
     - out
     - 8
     - write response ID
   * - ``axi_bresp``
     - out
     - 2
     - OKAY or DECERR
   * - ``axi_arvalid``, ``axi_arready``
     - in, out
     - 1, 1
     - read address handshake
   * - ``axi_arid``, ``axi_araddr``, ``axi_arlen``, ``axi_arsize``,
       ``axi_arburst``, ``axi_arlock``, ``axi_arcache``, ``axi_arprot``,
       ``axi_arqos``
     - in
     - as AW
     - read address, as for the write address channel
   * - ``axi_rvalid``, ``axi_rready``
     - out, in
     - 1, 1
     - read data handshake
   * - ``axi_rid``
     - out
     - 8
     - read ID
   * - ``axi_rdata``
     - out
     - 512
     - read data, the whole line that holds the beat
   * - ``axi_rresp``
     - out
     - 2
     - OKAY, SLVERR or DECERR
   * - ``axi_rlast``
     - out
     - 1
     - last beat of the burst
   * - ``axi_ruser``
     - out
     - 1
     - poison, set only with SLVERR

APB4 register port
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - port
     - dir
     - width
     - description
   * - ``apb_psel``, ``apb_penable``
     - in
     - 1, 1
     - select and access phase
   * - ``apb_pwrite``
     - in
     - 1
     - write
   * - ``apb_paddr``
     - in
     - 12
     - byte address
   * - ``apb_pwdata``
     - in
     - 32
     - write data
   * - ``apb_pstrb``
     - in
     - 4
     - write byte strobes
   * - ``apb_pprot``
     - in
     - 3
     - ignored
   * - ``apb_pready``
     - out
     - 1
     - transfer complete
   * - ``apb_prdata``
     - out
     - 32
     - read data
   * - ``apb_pslverr``
     - out
     - 1
     - transfer error

Q-channel and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - port
     - dir
     - width
     - description
   * - ``qreqn``
     - in
     - 1
     - quiesce request, active low, asynchronous
   * - ``qacceptn``
     - out
     - 1
     - quiesce accepted, active low
   * - ``qdeny``
     - out
     - 1
     - quiesce denied
   * - ``qactive``
     - out
     - 1
     - work is waiting or in progress
   * - ``irq_error``
     - out
     - 1
     - error log and device marking interrupt, level
   * - ``irq_fatal``
     - out
     - 1
     - subchannel failure interrupt, level
   * - ``irq_protocol``
     - out
     - 1
     - AXI protocol error interrupt, level

PHY ports
~~~~~~~~~

There is one PHY port per subchannel. Every signal is an array indexed by
the subchannel, and the widths below are per subchannel.

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - port
     - dir
     - width
     - description
   * - ``dfi_cmd``
     - out
     - 4 x 56
     - four command slots of type ``mdn_slot_t``, registered
   * - ``dfi_wrdata_en``
     - out
     - 1
     - write data valid on ``dfi_wrdata``
   * - ``dfi_wrdata``
     - out
     - 320
     - eight write beats of 40 bits
   * - ``dfi_rddata_en``
     - out
     - 1
     - read data expected, two cycles per RD
   * - ``dfi_rddata_valid``
     - in
     - 1
     - read data valid on ``dfi_rddata``
   * - ``dfi_rddata``
     - in
     - 320
     - eight read beats of 40 bits
   * - ``dfi_reset_n``
     - out
     - 1
     - DRAM reset, active low
   * - ``dfi_init_start``, ``dfi_init_complete``
     - out, in
     - 1, 1
     - PHY init handshake
   * - ``dfi_lp_req``, ``dfi_lp_ack``
     - out, in
     - 1, 1
     - PHY low-power handshake
   * - ``dfi_ctrlupd_req``, ``dfi_ctrlupd_ack``
     - out, in
     - 1, 1
     - controller-initiated update, not used (request held low)
   * - ``dfi_phyupd_req``, ``dfi_phyupd_ack``
     - in, out
     - 1, 1
     - PHY-initiated update handshake

PHY port protocol
-----------------

Command slots
~~~~~~~~~~~~~

Each cycle ``dfi_cmd`` carries four slots. Slot k stands for tCK k of the
cycle, so slot 0 is the earliest. A subchannel issues at most one row-class
command and one column command per cycle. The row-class command is placed in
slot 0 and the column command in slot 2, and slots 1 and 3 are always empty.
Commands of one cycle take effect in slot order. An empty slot is CMD_NOP
with every other field zero. In ``dfi_cmd[s]``, slot k occupies bits
56k+55 to 56k.

.. list-table:: Slot layout (``mdn_slot_t``)
   :header-rows: 1
   :widths: 14 14 72

   * - bits
     - field
     - description
   * - 55:51
     - cmd
     - command type (``mdn_cmd_e``)
   * - 50
     - rank
     - rank
   * - 49:47
     - bg
     - bank group
   * - 46:45
     - bank
     - bank within the bank group, or the bank index of a same-bank
       command
   * - 44:27
     - row
     - row
   * - 26:16
     - col
     - device column, the line column shifted left by four (bits 3:0
       zero)
   * - 15:0
     - payload
     - opaque mode-register payload of MRW and MPC

A field that a command does not use is zero, with one exception: a column
command carries the row of its bank's open row, so that the PHY port can
rebuild the coordinates of the line for error reports.

.. list-table:: Command encoding (``mdn_cmd_e``)
   :header-rows: 1
   :widths: 8 14 8 70

   * - code
     - command
     - slot
     - fields used
   * - 0
     - CMD_NOP
     - any
     - none
   * - 1
     - CMD_ACT
     - 0
     - rank, bg, bank, row
   * - 2
     - CMD_PREPB
     - 0
     - rank, bg, bank
   * - 3
     - CMD_PREAB
     - 0
     - rank
   * - 4
     - CMD_PRESB
     - 0
     - rank, bank (that bank in every bank group)
   * - 5
     - CMD_REFAB
     - 0
     - rank
   * - 6
     - CMD_REFSB
     - 0
     - rank, bank (that bank in every bank group)
   * - 7
     - CMD_RFMAB
     - 0
     - rank
   * - 8
     - CMD_RFMSB
     - 0
     - rank, bank (that bank in every bank group)
   * - 9
     - CMD_RD
     - 2
     - rank, bg, bank, col, row
   * - 10
     - CMD_RDA
     - 2
     - rank, bg, bank, col, row, with auto-precharge
   * - 11
     - CMD_WR
     - 2
     - rank, bg, bank, col, row
   * - 12
     - CMD_WRA
     - 2
     - rank, bg, bank, col, row, with auto-precharge
   * - 13
     - CMD_MRW
     - 0
     - rank, payload
   * - 14
     - CMD_MRR
     - 0
     - not issued by this release
   * - 15
     - CMD_MPC
     - 0
     - rank, payload
   * - 16
     - CMD_SRE
     - 0
     - rank
   * - 17
     - CMD_SRX
     - 0
     - rank
   * - 18
     - CMD_PDE
     - 0
     - rank
   * - 19
     - CMD_PDX
     - 0
     - rank

Codes 20 to 31 are never driven. The MRW and MPC payloads are passed
through from the mode-register write list without interpretation, except the
two ZQ calibration MPCs of the init sequence, whose payloads are 0x0005
(start) and 0x0004 (latch).

Bank and rank states
~~~~~~~~~~~~~~~~~~~~

The controller keeps every command legal for the state of its bank and rank.
The DRAM model checks the following rules:

* ACT goes only to a closed bank.
* RD, RDA, WR and WRA go only to an open bank, and their row field equals
  the bank's open row.
* PREpb, PREab and PREsb may go to closed banks, which stay closed.
* REFab, RFMab, MRW, MPC and SRE go only to a rank whose banks are all
  closed. REFsb and RFMsb go only to a rank where the addressed bank is
  closed in every bank group.
* A rank in power-down receives only PDX, and a rank in self-refresh only
  SRX. PDE may leave banks open.
* While ``dfi_reset_n`` is low, and until the init sequence issues its first
  command, every slot is empty. During init only MRW and MPC are issued.

Command timing
~~~~~~~~~~~~~~

A timing constraint between two commands is met when the difference of
their cycle numbers is at least the programmed value. The register tables
give the pairs and scopes of each field. In addition:

* A precharge of a bank is a PREpb to it, a PREab to its rank or a PREsb to
  its bank index. An RDA acts as a precharge of its bank in the later of the
  cycles c + ``trtp`` and a + ``tras``, where c is the RDA's cycle and a the
  cycle of the bank's ACT. A WRA does the same with ``twr`` in place of
  ``trtp``.
* ``tfaw`` is met when ACT n+4 of a rank is at least ``tfaw`` cycles after
  ACT n of that rank. Victim-refresh ACTs count.
* RD to WR is constrained by ``trtw`` alone, whatever the rank and bank
  group.
* The distance between any two column commands of a subchannel is at least
  two cycles, because a burst takes two cycles of the data bus. The
  minimum values of ``tccd_s``, ``trdrd_rank`` and ``twrwr_rank`` ensure
  it.
* ``tzqcal`` separates the ZQ start and ZQ latch MPCs of one rank, and
  ``tzqlat`` follows the latch.

Write data
~~~~~~~~~~

Let C be the cycle in which a WR or WRA is on ``dfi_cmd``. Then
``dfi_wrdata_en`` is high in cycles C + ``twl`` and C + ``twl`` + 1, and
``dfi_wrdata`` carries beats 0 to 7 of the burst in the first of those
cycles and beats 8 to 15 in the second. Within ``dfi_wrdata``, beat b of the
cycle occupies bits 40b+39 to 40b. ``dfi_wrdata_en`` is low in every other
cycle, and ``dfi_wrdata`` is then not defined.

Read data
~~~~~~~~~

Let C be the cycle in which an RD or RDA is on ``dfi_cmd``. Then
``dfi_rddata_en`` is high in cycles C + ``trl`` and C + ``trl`` + 1. The PHY
returns every burst as two cycles with ``dfi_rddata_valid`` high, beats 0 to
7 in the first and beats 8 to 15 in the second, laid out as for writes. The
two cycles need not be adjacent, the delay is the PHY's, and bursts return
in the order of their RDs. The controller has no backpressure on read data.

A read is outstanding from its RD until its second half has arrived. A
counter counts the cycles in which a read is outstanding and no
``dfi_rddata_valid`` arrives, and restarts at zero on every
``dfi_rddata_valid`` and whenever no read is outstanding. When it reaches
``trd_timeout`` the subchannel is fatally failed (see Error responses). Read
data with no read outstanding, or arriving after the subchannel has failed,
is ignored.

Because bursts are matched to reads by order, the PHY must never drop a
burst. A dropped burst cannot be told from a late one, so each later burst
would be given to the wrong read, until a timeout catches the last read.
This is a known limit of the design.

Init, low-power and update handshakes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dfi_reset_n`` is low during a core reset and from then until the init
sequence releases it. It is never asserted again before the next core
reset.

``dfi_init_start`` rises when the init sequence starts and stays high until
``dfi_init_complete`` is high. The PHY then keeps ``dfi_init_complete``
high. Both subchannels run the init sequence together.

``dfi_lp_req`` of a subchannel rises when all of its ranks are in
self-refresh and low power is wanted (see Power management). The PHY raises
``dfi_lp_ack`` once it is in low power. For the exit, the controller lowers
``dfi_lp_req`` and issues no command until the PHY has lowered
``dfi_lp_ack``.

For a PHY-initiated update the PHY raises ``dfi_phyupd_req`` and holds it
until its update is done. The controller raises ``dfi_phyupd_ack`` when no
read is outstanding, no write data is pending, no forced refresh is pending
and the refresh debt of every rank of the subchannel is below its limit.
It issues no command while ``dfi_phyupd_ack`` is high, and lowers it in the
cycle after ``dfi_phyupd_req`` falls. An update must end within one refresh
interval (``trefi`` cycles), which is the longest update that the refresh
debt allows for.

The controller does not initiate PHY updates. ``dfi_ctrlupd_req`` is held
low and ``dfi_ctrlupd_ack`` is ignored.

Data layout and chipkill code
-----------------------------

Data layout
~~~~~~~~~~~

In beat b of a burst (0 to 15), device d drives bits 4d+3 to 4d of the
40-bit beat. Data beat b holds line bits 32b+31 to 32b, so device d (0 to
7) carries line bits 32b+4d+3 to 32b+4d. Symbol k of device d (k from 0 to
7) is the 8-bit value whose high nibble is the device's nibble in beat 2k+1
and whose low nibble is its nibble in beat 2k. Codeword k is symbol k of
devices 0 to 9 and covers line bytes 8k to 8k+7. The first cycle of a burst
carries codewords 0 to 3 and the second cycle codewords 4 to 7.

Chipkill code
~~~~~~~~~~~~~

Each codeword is a shortened narrow-sense RS(10,8) codeword over GF(2^8)
with the primitive polynomial x^8+x^4+x^3+x^2+1 and α = 2. The generator
polynomial is (x + α)(x + α^2) = x^2 + 6x + 8. Device d holds the
coefficient of x^(9-d), so device 0 is the highest-order message symbol and
devices 8 and 9 hold the check symbols, device 8 the coefficient of x. This
is the systematic code of the galois package's ``ReedSolomon(255, 253)``
with default arguments, shortened to eight message symbols and given the
symbols of devices 0 to 7 in that order. The syndromes of a codeword are
S1 = c(α) and S2 = c(α^2).

A codeword with S1 and S2 both zero is clean. A codeword has a single-symbol
location p (0 to 9) when S1 and S2 are both non-zero and S2 = S1 · α^(9-p),
and the error value is then S1^2 / S2. The line decision in CORRECT mode
with no failed-device mark is:

* every codeword is clean: ECC_CLEAN;
* every codeword that is not clean has a single-symbol location, and all of
  them are the same device: ECC_CORRECTED, and the data is corrected;
* otherwise: ECC_UNCORR, and the data is returned as read.

Erasure mode applies in CORRECT mode when the rank of the line has a valid
failed-device mark f. Every codeword is then corrected at position f by the
value S1 / α^(9-f), and the line is ECC_UNCORR if any codeword has
S2 ≠ S1 · α^(9-f). Otherwise the line is ECC_CORRECTED with device f when
any codeword was not clean, and ECC_CLEAN when every codeword was clean.
The mark is sampled once per line, at decoder stage 1, so a line is decoded
wholly with or wholly without it. Note that every read of a marked rank
whose failed device returns wrong data is then reported as corrected, so
the error log overflows and correction write-backs are offered for such
lines until the error manager filters them.

An ECC_CORRECTED report carries the device, the first codeword that was not
clean and its syndromes. ECC_UNCORR and ECC_FATAL reports carry device 15.
The syndromes go in the report as S1 in bits 15:8 and S2 in bits 7:0.

.. list-table:: ECC modes
   :header-rows: 1
   :widths: 14 86

   * - mode
     - behaviour
   * - OFF
     - Check symbols are written and never checked. Every line is
       ECC_CLEAN, so poisoned lines read back as OKAY with their stored
       data.
   * - DETECT
     - Any codeword that is not clean makes the line ECC_UNCORR. Marks are
       ignored.
   * - CORRECT
     - Single-device correction, or erasure mode for a marked device, as
       above.

Poison
~~~~~~

A line written while its write entry is poisoned has both check symbols of
every codeword inverted (XORed with 0xFF). No single-symbol location and no
erasure position explains this pattern, and in erasure mode the line stays
uncorrectable whatever the marked device returns. Every later read of the
line in DETECT or CORRECT mode is therefore ECC_UNCORR until the line is
rewritten.

Read responses
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 14 10 54

   * - line
     - RRESP
     - RUSER
     - data
   * - ECC_CLEAN, ECC_CORRECTED
     - OKAY
     - 0
     - the line
   * - ECC_UNCORR, forward from a poisoned entry
     - SLVERR
     - 1
     - not specified
   * - ECC_FATAL
     - SLVERR
     - 1
     - zero
   * - out of range
     - DECERR
     - 0
     - zero

Host transactions
-----------------

Bursts and lines
~~~~~~~~~~~~~~~~

Each port splits a burst into line requests, one per 64-byte line, in the
order of its beats. The address of every beat follows the AXI4 rules for
FIXED, INCR and WRAP bursts and for unaligned first beats. Consecutive beats
that fall in one line are coalesced into one line request. All beats of a
FIXED burst therefore form one line request, and so do the beats of a
narrow burst within one line. INCR bursts of up to 256 beats, WRAP bursts of
2, 4, 8 and 16 beats and FIXED bursts of up to 16 beats are supported at
every AxSIZE from 0 to 6. A burst that breaks the AXI4 rules (AxSIZE 7, a
WRAP of another length or an unaligned WRAP) gets its normal responses
(one B, or one R beat per beat), with data and effect not specified, and it
never stalls other traffic.
An INCR burst must not cross a 4 KiB boundary, as AXI4 requires. Such a burst
is not detected, and its beat addresses wrap inside the 4 KiB page of its
start address, so its data and effect are undefined.

Byte lane i of the data bus is byte i of a line. A write line request writes
exactly the bytes whose WSTRB bit is set in one of its beats, and a later
beat wins over an earlier one. Strobes are not masked by the beat address.
A line whose strobes are all zero changes nothing, and the controller may
either drop it or rewrite the line unchanged. Every R beat carries the whole
line that holds its address, so all 64 byte lanes are valid.

The write burst length is taken from AWLEN. The controller takes exactly
AWLEN+1 beats on W, and WLAST is not used for framing. A burst in which
WLAST is high on a beat other than the last, or low on the last beat, counts
once in the port's ``wlast_mismatch`` counter and sets the port's
``wlast`` interrupt bit. Its data is written as for a correct burst. WREADY
is given only for beats of an accepted AW, so W data is not taken ahead of
its address.

Write responses
~~~~~~~~~~~~~~~

A write burst gets its B response once every one of its lines has passed
its ordering point (see Ordering). B responses of a port are returned in AW
order, whatever the IDs. BRESP is DECERR if any line of the burst was out of
range, and OKAY otherwise. EXOKAY is never returned.

Read responses and order
~~~~~~~~~~~~~~~~~~~~~~~~

Each read line takes a slot of the 64-line return buffer before it leaves
its port, so a read burst waits at its port while the buffer is full. Read
data of one ID on one port is returned in AR order, and the lines of a burst
in burst order, even when they come from both subchannels out of order. R
beats of different IDs may interleave at any beat. RLAST marks the last beat
of each burst. RRESP and RUSER are given per beat from the beat's line.

Priority
~~~~~~~~

The priority of every line of a burst is the number of ``SCHED_QOS``
thresholds that its AxQOS is at least. Priority and urgency affect only the
scheduling order, never the ordering rules below.

Exclusive accesses
~~~~~~~~~~~~~~~~~~

Exclusive accesses are not supported, and the controller behaves as AXI4
defines for such a slave. An exclusive read is performed and returns OKAY.
An exclusive write is performed and returns OKAY.

Ordering
--------

Each subchannel has one ordering point, in its write buffer. Line requests
to one line take effect in the order in which they pass the ordering point
of that line's subchannel, and each takes effect whole at that instant. A
read returns the line as left by every write that passed before it. A write
line has passed when it is merged into or allocated to a write entry, and a
read line when the ordering point accepts it, to be forwarded or given a
read entry. An out-of-range line passes no ordering point and counts as
passed when its port reaches it.

The following orders are fixed:

* Read lines of one port to one subchannel pass its ordering point in the
  order of their AR handshakes, and write lines in the order of their AW
  handshakes. The lines of a burst pass in burst order. Two writes of one
  port to one line therefore take effect in AW order.
* A read whose AR handshake comes after the B handshake of a write (on
  either port) sees that write or a later one.
* Read data of one ID on one port returns in AR order.
* B responses of one port return in AW order.

Every other order between requests to one line is free. In particular, the
order in which the two ports reach one ordering point is decided by a
round-robin crossbar, and the order of a port's read and write channels is
free. The reference model must accept any order that respects the rules
above.

.. list-table:: Requests meeting on one line or resource
   :header-rows: 1
   :widths: 30 70

   * - case
     - outcome
   * - same line from both ports
     - Order free. The line requests take effect in the order in which they
       pass the ordering point, one at a time.
   * - read and write to one line both in flight
     - If the write passed first, the read is forwarded from the youngest
       write entry of the line once that entry's data is complete, and
       returns its data. If the read passed first, a write never issues to
       the DRAM before that read's RD, so the read returns the old line.
   * - read of a line whose WR is being drained
     - The read is forwarded while the entry is still held. Once the entry
       has been released its WR has issued, so the RD, which follows it on
       the DRAM, returns the new data.
   * - write to a line with a write entry
     - If the youngest entry of the line is open, the write merges into it
       under its strobes. Otherwise it takes a new entry, which issues after
       the older one. Either way the bytes end as if the writes were
       applied in order. An entry closes when its WR is picked and while a
       forward waits on it.
   * - partial write
     - The bytes not written come from the line as it was when the partial
       write passed the ordering point. A fill read is placed in the read
       queue in the same cycle, or it is forwarded from an older entry of
       the line. Writes that merge before the fill returns keep their
       bytes.
   * - partial write whose fill is uncorrectable, fatal or forwarded from a
       poisoned entry
     - The entry is poisoned. A forward from it returns SLVERR with poison,
       a partial write filled from it is poisoned too, and the line is
       written with the poison pattern. The flag clears when writes merged
       into the entry have set every byte strobe, and the line is then
       written normally. Whether a later partial write merges into the
       poisoned entry or takes a new one depends on timing, so two partial
       writes that together cover the line may leave it clean or poisoned.
   * - correction write-back against host writes
     - A write-back of a corrected line never merges. It is dropped if any
       write entry of its line exists, or if any write passed this
       subchannel's ordering point since its read did. A host write always
       wins, and the line never returns to older data.
   * - fill and host read of one line
     - Both see the line as of their own passing, with the same rules.
   * - scrub read of a line with a write entry
     - The scrub read is skipped. The line is about to be rewritten.
   * - same-ID reads across subchannels
     - Lines may complete out of order on the two subchannels. The return
       buffer releases them in AR order for the ID.
   * - out-of-range lines inside a burst
     - Out-of-range write lines are dropped and out-of-range read lines
       return DECERR with zero data. The other lines of the burst are
       performed normally. The B response is DECERR.
   * - exclusive access
     - Performed as a normal access, OKAY.
   * - WLAST mismatch
     - AWLEN decides the length. Counted, and the protocol interrupt bit is
       set.
   * - read-queue entries
     - Fills and scrubs have priority. Host reads keep one entry in reserve
       for them, and a partial write is accepted only when a read entry is
       free for its fill.
   * - write-data RAM write port
     - Fill data is written ahead of host merges, and the ordering point
       takes no host request in those cycles.
   * - return buffer write port
     - Each subchannel has a one-line holding register, and the two take
       turns. No decoded line is lost.
   * - failed-device mark changing with reads in flight
     - Each line is decoded wholly with or wholly without the mark. A line
       that has one bad device is correct either way.
   * - ``MARK`` written by firmware and the error manager in one cycle
     - The error manager's mark is kept.
   * - ``DEV_CNT`` written by firmware during an increment
     - The written value is kept.
   * - ``INT_STATUS`` cleared as its source fires
     - The bit stays set.
   * - error log pop and push in one cycle
     - Both take effect, so a full log accepts the push.

Init sequence
-------------

After a core reset the controller is in the CONFIG state. ``dfi_reset_n``
is low, every AXI READY is low and every slot is empty. Firmware programs
the static fields, the mode-register write list and any dynamic fields, and
then writes ``INIT_CTRL.start``. The state becomes RUNNING and the sequence
is:

#. ``dfi_init_start`` rises on both subchannels, and the sequence waits for
   ``dfi_init_complete`` on both.
#. ``dfi_reset_n`` stays low for at least ``reset_hold`` more cycles, then
   rises.
#. The sequence waits at least ``reset_wait`` cycles.
#. For rank 0, and then rank 1 when ``two_ranks`` is set, the entries
   0 to ``mrw_count`` - 1 of the list are processed in order on both
   subchannels. An MRW entry issues CMD_MRW with its payload, an MPC entry
   issues CMD_MPC with its payload, a WAIT entry waits for at least payload
   cycles and an END entry ends the list for that rank.
#. With ``zq_en`` set, for rank 0 and then rank 1, the sequence issues the
   ZQ start MPC, waits at least ``tzqcal`` cycles, issues the ZQ latch MPC
   and waits at least ``tzqlat`` cycles.
#. The state becomes DONE. The refresh timers start with zero debt, and the
   AXI ports begin to accept requests.

Command spacing during init follows the timing fields, so consecutive MRWs
are ``tmrw`` apart and the first command after an MRW is ``tmrd`` after it.
From DONE on, static fields can no longer be written. Only a core reset
returns the controller to CONFIG.

Power management
----------------

Power-down
~~~~~~~~~~

With ``pd_en`` set, a rank of a subchannel enters power-down (PDE) after
``pd_idle`` cycles in which it had no queued request, no command and no
pending refresh, RFM, victim refresh or bank lock. Banks may stay open. The
rank leaves power-down (PDX) when a request for it arrives or maintenance
needs it, and ``txp`` then passes before its next command. The address
decode of an AR or AW handshake is sent to the power manager in the
handshake cycle, so the exit starts before the request reaches the queue.
Any command to a rank restarts its idle count.

Self-refresh
~~~~~~~~~~~~

A rank enters self-refresh (SRE) in two cases: with ``sr_en`` set after
``sr_idle`` idle cycles, or on a Q-channel quiesce. Entry needs the
subchannel's queues and write buffer empty, all banks of the rank closed
and no refresh debt (debt zero or below). A rank in power-down whose idle
time reaches ``sr_idle`` first leaves power-down and pulls in refreshes
until its debt is zero or below. A rank leaves self-refresh (SRX) on demand
as from power-down, and ``txs`` then passes before its next command.

The refresh timer of a rank stops in self-refresh. At every self-refresh
exit one refresh interval is added to the rank's refresh debt. Because entry
needs zero debt, a refresh of all banks (one REFab, or a REFsb of each of the
four bank indices) always follows an exit before the next entry.

When every rank of a subchannel is in self-refresh, the controller raises
``dfi_lp_req`` of that subchannel. Before an SRX it lowers ``dfi_lp_req``
and waits for ``dfi_lp_ack`` to fall. In self-refresh the clock gates of
every unit except the power manager, the register file and the wake-up
logic are disabled while every rank of both subchannels is in
self-refresh, and refresh timers, LFSRs, scrub timers and idle counters
stop.

Q-channel
~~~~~~~~~

``qreqn`` passes a two-flop synchronizer. The Q-channel states are those of
``PWR_STATUS.q_state``.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - state
     - behaviour
   * - RUN
     - Normal operation, ``qacceptn`` high, ``qdeny`` low. When ``qreqn``
       falls, the state becomes DENIED if init is not DONE or a subchannel
       is fatally failed, and REQUEST otherwise.
   * - REQUEST
     - AWREADY and ARREADY are held low. W beats of accepted AWs are still
       taken. Every queued read and write is drained, whatever the
       watermarks, and every B and R response is returned. Every rank then
       enters self-refresh, ``dfi_lp_req`` is raised on both subchannels,
       and once both ``dfi_lp_ack`` are high ``qacceptn`` falls. If a
       subchannel fails fatally during the drain, the state becomes DENIED.
   * - STOPPED
     - Every AXI READY is low. When ``qreqn`` rises the state becomes EXIT.
   * - EXIT
     - ``dfi_lp_req`` falls on both subchannels. Once both ``dfi_lp_ack``
       are low, ``qacceptn`` rises and the state becomes RUN. The ranks
       stay in self-refresh and leave it on demand.
   * - DENIED
     - ``qdeny`` is high and traffic continues. When ``qreqn`` rises the
       state becomes CONTINUE.
   * - CONTINUE
     - ``qdeny`` falls and the state becomes RUN.

``qactive`` is high while an AXI address is waiting on any port, or any
queue, buffer or response is not empty. ``qreqn`` must be high when a core
reset ends. If it is low, the request is denied because init has not
completed.

Maintenance
-----------

Refresh
~~~~~~~

Each rank of each subchannel has a refresh debt. It is zero when init
completes, rises by one every ``trefi`` cycles counted from then (the count
stops while the rank is in self-refresh) and by one at every self-refresh
exit. A REFab lowers it by one. In same-bank mode the debt falls by one when
each of the four bank indices has had one REFsb more than at the previous
decrement. The debt stays between minus ``limit`` and ``limit``.

A refresh is pulled in when the rank has no queued request and its debt is
above minus ``limit``. It is postponed while requests for the rank are
waiting and the debt is below ``limit``. When the debt reaches ``limit`` the
refresh is forced: its banks are locked and closed, and it issues before the
next interval ends. Because an idle rank pulls in refreshes, it reaches a
debt of minus ``limit`` before it enters power-down. A pulled-in refresh
does not wake a rank in power-down. A forced refresh, a victim refresh or a
forced RFM does, so an idle rank wakes for refresh about once every
2 · ``limit`` intervals.

Row hammer
~~~~~~~~~~

Each bank has a 16-bit maximal-length LFSR, which never holds zero. It steps
on every ACT to the bank from a queue entry, and the ACT is sampled when the
LFSR value is at most ``prob``. The row of a sampled ACT is queued as an
aggressor in the bank's two-entry queue. A sample of a row already queued
is discarded, and a sample that finds the queue full is dropped and counted
in ``rh_drop``. Each aggressor is answered by the programmed response: ACT
and PRE to each victim row at distance 1 (``resp`` = 1) or at distances 1
and 2 (``resp`` = 2), or one RFMsb to the bank index (``resp`` = 3). Victim
rows below zero or above the largest row that the address map can produce
are skipped. With ``resp`` = 0 nothing is sampled.

Each bank also has a rolling activation count. It rises by one on every ACT
to the bank, victim ACTs included, and falls by ``raa_dec`` (not below zero)
on every REFab or RFMab of its rank and every REFsb or RFMsb of its bank
index. When it reaches ``raa_thr``, no further ACT to the bank issues until a
forced RFMsb to its bank index has issued. The count never exceeds
``raa_thr``. This backstop works whatever the response setting.

Patrol scrub and error manager
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``scrub_en`` set, one scrub read is issued every ``scrub_interval``
cycles, alternating between the subchannels. Each subchannel walks its lines
with the line column changing fastest, then bank, bank group, row and rank,
over the rows that the address map can produce and the ranks in use. Scrub
reads are low-priority internal reads. A scrub read that finds a write entry
of its line is skipped.

A host or scrub read that decodes ECC_CORRECTED queues a write-back of the
corrected line, subject to the drop rule in Ordering. A fill never queues a
write-back. Every ECC_CORRECTED line raises its device's ``DEV_CNT`` counter.
When a counter reaches ``dev_thr`` and the rank has no valid mark, the error
manager marks that device failed, which puts the rank in erasure mode, and
sets the ``dev_marked`` interrupt bit. Only one device per subchannel and
rank can be marked.

Error responses
---------------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - case
     - response
   * - read line at or above the capacity
     - DECERR with zero data on each of its beats
   * - write line at or above the capacity
     - dropped, and BRESP is DECERR
   * - read line decoded ECC_UNCORR
     - SLVERR with RUSER[0] = 1, reported to the error log
   * - read forwarded from a poisoned write entry
     - SLVERR with RUSER[0] = 1
   * - read line decoded ECC_CORRECTED
     - OKAY with corrected data, reported to the error log, counted
       against the device, write-back queued
   * - read timeout
     - The subchannel is fatally failed until a core reset.
       ``STATUS.fatal`` and the ``fatal`` interrupt bit are set. Every
       outstanding and later read to it returns SLVERR with RUSER[0] = 1
       and zero data (ECC_FATAL). Writes to it are still acknowledged
       with OKAY.
   * - WLAST mismatch
     - counted, ``wlast`` interrupt bit set, burst length from AWLEN
   * - AXI burst that breaks the AXI4 rules
     - normal responses, data and effect not specified
   * - error log full
     - report dropped, ``ERRLOG_OVF`` counts it, ``log_overflow`` bit set
   * - row-hammer aggressor queue full
     - sample dropped, ``rh_drop`` counts it
   * - APB error cases
     - PSLVERR, no change (see Registers)
   * - read data with no read outstanding
     - ignored

Reset behaviour
---------------

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - interface
     - during a core reset (``rst_n``)
     - during an APB reset (``preset_n``)
   * - AXI ports
     - All READY and VALID outputs low. Every queued request, buffered
       line and pending response is dropped.
     - unaffected
   * - PHY ports
     - Every slot empty, ``dfi_wrdata_en``, ``dfi_rddata_en``,
       ``dfi_init_start``, ``dfi_lp_req``, ``dfi_ctrlupd_req`` and
       ``dfi_phyupd_ack`` low, ``dfi_reset_n`` low.
     - unaffected
   * - registers
     - Every register returns to its reset value. The init state is
       CONFIG.
     - unaffected, including the error log and interrupt state
   * - APB port
     - Every transfer completes within three wait states with
       ``apb_pready`` and ``apb_pslverr`` high and changes nothing.
     - ``apb_pready`` and ``apb_pslverr`` low, ``apb_prdata`` zero. The
       transfer in flight is abandoned.
   * - Q-channel and interrupts
     - ``qacceptn`` high, ``qdeny``, ``qactive`` and the interrupt
       outputs low.
     - unaffected

When both resets are asserted, the APB port behaves as in an APB reset.

A core reset alone drops all traffic without responses, so the AXI masters
must be reset with it. The DRAM is put back in reset and the init sequence
must run again. In the first cycle after a core reset every AXI READY is
low, and it stays low until init is DONE. An APB transfer in that cycle is
served normally, in the CONFIG state.

An APB reset alone leaves traffic and register values untouched. A write in
flight takes effect whole or not at all, because a register is written only
by one commit strobe from stable registered address and data, and the
synchronized APB reset blocks that strobe. After the APB reset ends, a
transfer that is in its access phase in the first cycle out of reset
completes normally. A transfer
presented while the interface is still in reset sees ``apb_pready`` low
until then.

When one reset is asserted, its effect on logic in the other domain that
stays live (the core's reset state seen by the APB interface, and the APB
write into the register file) passes through the reset synchronizer and is
blocked before it can act, so no live register ever sees a partial write.

Registers
---------

The register file sits on the APB4 port. The address is a 12-bit byte
address and every register is 32 bits wide and 32-bit aligned. All register
values, including the configuration, are reset by the core reset (``rst_n``).
The APB reset (``preset_n``) resets only the APB interface.

Access
~~~~~~

Every transfer has exactly six wait states, so ``apb_pready`` is high in
its seventh access cycle. The wait states let the assertion of either reset
reach the other domain through its synchronizer before a write can commit.
A write takes effect before ``apb_pready`` rises, so a read in the next
transfer returns the new value. Byte lanes with ``apb_pstrb`` low
are not written. ``apb_pprot`` is ignored.

.. list-table:: Access types
   :header-rows: 1
   :widths: 10 90

   * - type
     - behaviour
   * - RW
     - Read and write. A static RW field can be written only in the CONFIG
       state (see ``INIT_STATUS``). A dynamic RW field can be written at any
       time and takes effect at the next decision that reads it.
   * - RO
     - Read only. A write to a read-only register returns PSLVERR.
   * - W1C
     - Reads the current status. Writing 1 to a bit clears it, writing 0 has
       no effect. If the hardware sets a bit in the cycle it is cleared, the
       bit stays set.
   * - W1
     - Writing 1 to a bit starts an action. The register reads as zero.

Reserved bits read as zero, and writes to them are ignored. Registers hold
either static or dynamic fields, never both, and a register that holds no
writable field is read-only as a whole.

A transfer completes with ``apb_pslverr`` high, and changes nothing, in the
following cases:

* the address is not listed below, or ``apb_paddr[1:0]`` is not zero (a read
  then returns zero data);
* a write to a read-only register;
* a write to a register with static fields while the state is not CONFIG;
* writing 1 to ``INIT_CTRL.start`` while the state is not CONFIG;
* a write that would store a reserved encoding: ``ECC_MODE.mode`` = 3,
  ``SCHED_PAGE.policy`` = 3, ``INIT_CFG.mrw_count`` above 64, a zero
  ``RH_RAA.raa_thr``, ``RH_RAA.raa_dec`` or ``REF_CTRL.limit``, or a
  ``MARK`` field with its valid bit set and a device number above 9;
* a write that would store a timing value below its minimum: 4 for
  ``twl`` and ``trl``, 2 for ``tccd_s``, ``trdrd_rank`` and
  ``twrwr_rank``;
* any transfer while the core is in reset. The transfer then completes
  within three wait states with ``apb_pready`` and ``apb_pslverr`` high.

Register map
~~~~~~~~~~~~

.. list-table:: Register map
   :header-rows: 1
   :widths: 16 20 10 10 44

   * - offset
     - name
     - access
     - kind
     - contents
   * - 0x000
     - ``ID``
     - RO
     -
     - block identifier
   * - 0x004
     - ``VERSION``
     - RO
     -
     - register map version
   * - 0x008
     - ``BUILD``
     - RO
     -
     - build parameters
   * - 0x010
     - ``INIT_CTRL``
     - W1
     -
     - init start
   * - 0x014
     - ``INIT_STATUS``
     - RO
     -
     - init state
   * - 0x020
     - ``STATUS``
     - RO
     -
     - fatal and busy status
   * - 0x024
     - ``PWR_STATUS``
     - RO
     -
     - power-down, self-refresh and Q-channel state
   * - 0x030
     - ``MARK``
     - RW
     - dynamic
     - failed-device marks
   * - 0x040
     - ``INT_RAW``
     - RO
     -
     - interrupt sources before the enable
   * - 0x044
     - ``INT_ENABLE``
     - RW
     - dynamic
     - interrupt enables
   * - 0x048
     - ``INT_STATUS``
     - W1C
     -
     - enabled interrupt sources
   * - 0x100 to 0x128
     - ``TIM_*``
     - RW
     - static
     - timing, eleven registers
   * - 0x140 to 0x168
     - ``MAP_*``
     - RW
     - static
     - address map and capacity, eleven registers
   * - 0x180
     - ``ECC_MODE``
     - RW
     - static
     - ECC mode
   * - 0x184
     - ``REF_CTRL``
     - RW
     - static
     - refresh mode and debt limit
   * - 0x188
     - ``INIT_CFG``
     - RW
     - static
     - mode-register write count, ZQ calibration enable
   * - 0x18C
     - ``INIT_HOLD``
     - RW
     - static
     - DRAM reset hold time
   * - 0x190
     - ``INIT_WAIT``
     - RW
     - static
     - wait after DRAM reset release
   * - 0x1C0
     - ``SCHED_PAGE``
     - RW
     - dynamic
     - page policy and timeout
   * - 0x1C4
     - ``SCHED_WM``
     - RW
     - dynamic
     - write-drain watermarks and batch length
   * - 0x1C8
     - ``SCHED_AGE``
     - RW
     - dynamic
     - age limit
   * - 0x1CC
     - ``SCHED_QOS``
     - RW
     - dynamic
     - QoS to priority thresholds
   * - 0x1D0
     - ``RH_CTRL``
     - RW
     - dynamic
     - row-hammer response and sampling probability
   * - 0x1D4
     - ``RH_RAA``
     - RW
     - dynamic
     - rolling activation threshold and decrement
   * - 0x1D8
     - ``SCRUB_CTRL``
     - RW
     - dynamic
     - patrol scrub enable
   * - 0x1DC
     - ``SCRUB_INT``
     - RW
     - dynamic
     - patrol scrub interval
   * - 0x1E0
     - ``DEV_THR``
     - RW
     - dynamic
     - device error threshold
   * - 0x1E4
     - ``PWR_CTRL``
     - RW
     - dynamic
     - power-down and self-refresh enables, power-down idle time
   * - 0x1E8
     - ``PWR_SR_IDLE``
     - RW
     - dynamic
     - self-refresh idle time
   * - 0x200 to 0x238
     - ``DEV_CNT_*``
     - RW
     - dynamic
     - corrected-line counters per device, twelve registers
   * - 0x300 to 0x314
     - ``ERRLOG_*``
     - mixed
     -
     - error log, six registers
   * - 0x400 to 0x4AC
     - ``EVT_*``
     - RO
     -
     - event counters
   * - 0x800 to 0x8FC
     - ``MRW_LIST[0]`` to ``MRW_LIST[63]``
     - RW
     - static
     - mode-register write list

Every other offset is undefined. The reset values in the tables below bring
up a two-rank DDR5-4800 RDIMM of 16 Gb x4 devices (speed bin with CL, tRCD
and tRP of 40 clocks) at a 600 MHz controller clock, except that the
mode-register write list must be loaded by firmware.

Identification and control
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 12 14 12 46

   * - register
     - bits
     - field
     - reset
     - description
   * - ``ID``
     - 31:0
     - id
     - 0x4D444E35
     - Reads "MDN5" in ASCII.
   * - ``VERSION``
     - 31:16
     - major
     - 0x0001
     - Register map major version.
   * -
     - 15:0
     - minor
     - 0x0000
     - Register map minor version.
   * - ``BUILD``
     - 7:0
     - rq_depth
     - 32
     - Read-queue entries per subchannel.
   * -
     - 15:8
     - wq_depth
     - 32
     - Write-queue entries per subchannel.
   * -
     - 19:16
     - bank_groups
     - 8
     - Bank groups per rank.
   * -
     - 23:20
     - banks
     - 4
     - Banks per bank group.
   * -
     - 27:24
     - ranks
     - 2
     - Largest supported rank count.
   * - ``INIT_CTRL``
     - 0
     - start
     - 0
     - Writing 1 in the CONFIG state starts the init sequence.
   * - ``INIT_STATUS``
     - 1:0
     - state
     - 0
     - 0 CONFIG, 1 RUNNING, 2 DONE. CONFIG is entered only by a core reset.
   * - ``STATUS``
     - 1:0
     - fatal
     - 0
     - Bit s is set while subchannel s is fatally failed (read timeout).
       It clears only with a core reset.
   * -
     - 2
     - busy
     - 0
     - An AXI request is waiting, or a queue, buffer or response is not
       empty. This is the ``qactive`` condition.
   * - ``PWR_STATUS``
     - 3:0
     - power_down
     - 0
     - Bit 2s+r is set while rank r of subchannel s is in power-down.
   * -
     - 7:4
     - self_refresh
     - 0
     - Bit 4+2s+r is set while rank r of subchannel s is in self-refresh.
   * -
     - 9:8
     - phy_lp
     - 0
     - Bit 8+s is set while ``dfi_lp_ack`` of subchannel s is high.
   * -
     - 14:12
     - q_state
     - 0
     - Q-channel state: 0 RUN, 1 REQUEST, 2 STOPPED, 3 EXIT, 4 DENIED,
       5 CONTINUE.
   * -
     - 16
     - qreqn
     - 1
     - ``qreqn`` after its synchronizer.
   * -
     - 17
     - qacceptn
     - 1
     - Current ``qacceptn``.
   * -
     - 18
     - qdeny
     - 0
     - Current ``qdeny``.
   * -
     - 19
     - qactive
     - 0
     - Current ``qactive``.

Failed-device marks
~~~~~~~~~~~~~~~~~~~

``MARK`` holds one failed-device mark for each subchannel and rank. Firmware
can write it at any time, and the error manager sets a mark when a device
reaches the error threshold. If both write a mark in the same cycle, the
error manager's value is kept. A mark affects every line that enters decoder
stage 1 after the write (see Chipkill code).

.. list-table::
   :header-rows: 1
   :widths: 16 12 14 12 46

   * - register
     - bits
     - field
     - reset
     - description
   * - ``MARK``
     - 3:0
     - dev_s0_r0
     - 0
     - Failed device of subchannel 0, rank 0 (0 to 9).
   * -
     - 7
     - valid_s0_r0
     - 0
     - The mark of subchannel 0, rank 0 is valid.
   * -
     - 11:8
     - dev_s0_r1
     - 0
     - Failed device of subchannel 0, rank 1.
   * -
     - 15
     - valid_s0_r1
     - 0
     - The mark of subchannel 0, rank 1 is valid.
   * -
     - 19:16
     - dev_s1_r0
     - 0
     - Failed device of subchannel 1, rank 0.
   * -
     - 23
     - valid_s1_r0
     - 0
     - The mark of subchannel 1, rank 0 is valid.
   * -
     - 27:24
     - dev_s1_r1
     - 0
     - Failed device of subchannel 1, rank 1.
   * -
     - 31
     - valid_s1_r1
     - 0
     - The mark of subchannel 1, rank 1 is valid.

Interrupts
~~~~~~~~~~

The three registers share one bit layout. A source bit in ``INT_RAW`` is set
by its event and stays set until firmware writes 1 to the same bit of
``INT_STATUS``, whatever the enable. ``INT_STATUS`` reads ``INT_RAW`` AND
``INT_ENABLE``. Each interrupt output is the OR of its group of
``INT_STATUS`` bits, registered, and is a level.

.. list-table::
   :header-rows: 1
   :widths: 10 18 14 58

   * - bit
     - source
     - output
     - set when
   * - 0
     - log
     - ``irq_error``
     - a report is written into the error log
   * - 1
     - log_overflow
     - ``irq_error``
     - a report is lost because the error log is full
   * - 2
     - dev_marked
     - ``irq_error``
     - the error manager sets a failed-device mark
   * - 8
     - fatal_s0
     - ``irq_fatal``
     - subchannel 0 becomes fatally failed
   * - 9
     - fatal_s1
     - ``irq_fatal``
     - subchannel 1 becomes fatally failed
   * - 16
     - wlast_p0
     - ``irq_protocol``
     - a write burst on port 0 has a WLAST that disagrees with AWLEN
   * - 17
     - wlast_p1
     - ``irq_protocol``
     - a write burst on port 1 has a WLAST that disagrees with AWLEN

``INT_ENABLE`` resets to zero. Every other bit of the three registers is
reserved.

Timing
~~~~~~

All timing fields are static and count controller cycles. A constraint is
met when the cycle distance between the two commands is at least the
programmed value (see Command timing). Row commands sit in slot 0 and column
commands in slot 2, so a row command that follows a column command is two
tCK closer than its cycle distance. Firmware adds those two tCK before it
rounds the column-to-row constraints (``trtp``, ``twr``) up to cycles. The
reset values are DDR5-4800 values for 16 Gb x4 devices with CL 40 and CWL
38, rounded up to whole cycles.

.. list-table::
   :header-rows: 1
   :widths: 16 12 14 12 46

   * - register
     - bits
     - field
     - reset
     - constraint
   * - ``TIM_ROW`` 0x100
     - 7:0
     - trcd
     - 10
     - ACT to RD, RDA, WR or WRA, same bank
   * -
     - 15:8
     - trp
     - 10
     - precharge to ACT, REF or RFM of the bank
   * -
     - 23:16
     - tras
     - 20
     - ACT to precharge, same bank
   * -
     - 31:24
     - trc
     - 30
     - ACT to ACT, same bank
   * - ``TIM_ACT`` 0x104
     - 7:0
     - trrd_l
     - 3
     - ACT to ACT, same rank and bank group
   * -
     - 15:8
     - trrd_s
     - 2
     - ACT to ACT, same rank, other bank group
   * -
     - 23:16
     - tfaw
     - 8
     - window holding at most four ACTs of one rank
   * - ``TIM_CCD`` 0x108
     - 7:0
     - tccd_l
     - 3
     - RD to RD, same rank and bank group
   * -
     - 15:8
     - tccd_l_wr
     - 12
     - WR to WR, same rank and bank group
   * -
     - 23:16
     - tccd_s
     - 2
     - RD to RD and WR to WR, same rank, other bank group
   * - ``TIM_RECOV`` 0x10C
     - 7:0
     - trtp
     - 5
     - RD to precharge, same bank
   * -
     - 15:8
     - twr
     - 30
     - WR to precharge, same bank (write latency, burst and tWR)
   * -
     - 23:16
     - twtr_l
     - 18
     - WR to RD, same rank and bank group (write latency, burst and
       tWTR_L)
   * -
     - 31:24
     - twtr_s
     - 13
     - WR to RD, same rank, other bank group
   * - ``TIM_BUS`` 0x110
     - 7:0
     - trtw
     - 4
     - RD to WR, any rank
   * -
     - 15:8
     - trdrd_rank
     - 3
     - RD to RD, other rank
   * -
     - 23:16
     - twrwr_rank
     - 3
     - WR to WR, other rank
   * -
     - 31:24
     - twrrd_rank
     - 3
     - WR to RD, other rank
   * - ``TIM_PWR`` 0x114
     - 7:0
     - txp
     - 5
     - PDX to any command, same rank
   * -
     - 15:8
     - tpd
     - 5
     - PDE to PDX and SRE to SRX, same rank
   * -
     - 23:16
     - tmrd
     - 9
     - MRW to any command other than MRW, and MPC to any command, same
       rank
   * -
     - 31:24
     - tmrw
     - 3
     - MRW to MRW, same rank
   * - ``TIM_LAT`` 0x118
     - 7:0
     - twl
     - 10
     - WR command cycle to the first write data cycle
   * -
     - 15:8
     - trl
     - 10
     - RD command cycle to the first ``dfi_rddata_en`` cycle
   * -
     - 23:16
     - tzqlat
     - 18
     - ZQ latch (MPC) to any command, same rank
   * - ``TIM_RFC`` 0x11C
     - 11:0
     - trfc
     - 177
     - REFab to any command, same rank
   * -
     - 27:16
     - trfcsb
     - 78
     - REFsb to ACT, REFsb or RFMsb of the refreshed banks and to the next
       REFsb or RFMsb of the rank
   * - ``TIM_RFM`` 0x120
     - 11:0
     - trfm
     - 177
     - RFMab to any command, same rank
   * -
     - 27:16
     - trfmsb
     - 78
     - RFMsb, as ``trfcsb`` for REFsb
   * - ``TIM_LONG`` 0x124
     - 11:0
     - txs
     - 183
     - SRX to any command, same rank
   * -
     - 27:16
     - tzqcal
     - 600
     - ZQ start (MPC) to ZQ latch (MPC), same rank
   * - ``TIM_REFI`` 0x128
     - 11:0
     - trefi
     - 2340
     - refresh interval (3.9 us)
   * -
     - 27:16
     - trd_timeout
     - 512
     - read timeout: cycles with a read outstanding and no read data

Address map
~~~~~~~~~~~

The host line address is the AXI byte address shifted right by six (34
bits, line-address bit 0 is byte-address bit 6). Each coordinate bit of a
line (subchannel, rank, bank group, bank, line column and row) is taken
from the line-address bit that its 6-bit selector names. A selector of 34 or
more gives a constant zero. When ``two_ranks`` is 0 the rank is 0 and
``rank_sel`` is ignored. With ``xor_en`` set, bank-group bit i is then XORed
with row bit i, and bank bit j with row bit 3+j. The selectors must name
distinct line-address bits, or lines alias. The device column driven on the
PHY port is the line column shifted left by four.

A line is in range when its line address shifted right by 20 is below
``capacity``, so the capacity counts units of 64 MiB. A line out of range
is not sent to a subchannel (see Error responses).

The reset map puts the bank-group bits just above the line offset, so a
sequential stream rotates across the eight bank groups, followed by the
bank, line column, subchannel, rank and row bits. Row bits 16 and 17 are
zero, and the capacity is 64 GiB.

.. list-table::
   :header-rows: 1
   :widths: 16 12 14 12 46

   * - register
     - bits
     - field
     - reset
     - description
   * - ``MAP_BG`` 0x140
     - 5:0
     - bg_sel[0]
     - 0
     - source of bank-group bit 0
   * -
     - 13:8
     - bg_sel[1]
     - 1
     - source of bank-group bit 1
   * -
     - 21:16
     - bg_sel[2]
     - 2
     - source of bank-group bit 2
   * - ``MAP_BA`` 0x144
     - 5:0
     - bank_sel[0]
     - 3
     - source of bank bit 0
   * -
     - 13:8
     - bank_sel[1]
     - 4
     - source of bank bit 1
   * -
     - 21:16
     - subch_sel
     - 12
     - source of the subchannel bit
   * -
     - 29:24
     - rank_sel
     - 13
     - source of the rank bit
   * - ``MAP_COL0`` 0x148
     - 5:0, 13:8, 21:16, 29:24
     - col_sel[0] to col_sel[3]
     - 5, 6, 7, 8
     - sources of line-column bits 0 to 3
   * - ``MAP_COL1`` 0x14C
     - 5:0, 13:8, 21:16
     - col_sel[4] to col_sel[6]
     - 9, 10, 11
     - sources of line-column bits 4 to 6
   * - ``MAP_ROW0`` 0x150
     - 5:0, 13:8, 21:16, 29:24
     - row_sel[0] to row_sel[3]
     - 14, 15, 16, 17
     - sources of row bits 0 to 3
   * - ``MAP_ROW1`` 0x154
     - 5:0, 13:8, 21:16, 29:24
     - row_sel[4] to row_sel[7]
     - 18, 19, 20, 21
     - sources of row bits 4 to 7
   * - ``MAP_ROW2`` 0x158
     - 5:0, 13:8, 21:16, 29:24
     - row_sel[8] to row_sel[11]
     - 22, 23, 24, 25
     - sources of row bits 8 to 11
   * - ``MAP_ROW3`` 0x15C
     - 5:0, 13:8, 21:16, 29:24
     - row_sel[12] to row_sel[15]
     - 26, 27, 28, 29
     - sources of row bits 12 to 15
   * - ``MAP_ROW4`` 0x160
     - 5:0, 13:8
     - row_sel[16], row_sel[17]
     - 63, 63
     - sources of row bits 16 and 17
   * - ``MAP_CTRL`` 0x164
     - 0
     - two_ranks
     - 1
     - two ranks per subchannel
   * -
     - 1
     - xor_en
     - 0
     - bank-group and bank XOR with low row bits
   * - ``MAP_CAP`` 0x168
     - 14:0
     - capacity
     - 1024
     - capacity in units of 64 MiB

Scheduling, refresh and row hammer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 12 14 12 46

   * - register
     - bits
     - field
     - reset
     - description
   * - ``ECC_MODE`` 0x180
     - 1:0
     - mode
     - 2
     - 0 OFF, 1 DETECT, 2 CORRECT. Static.
   * - ``REF_CTRL`` 0x184
     - 0
     - sb_mode
     - 1
     - 0 all-bank refresh, 1 same-bank refresh. Static.
   * -
     - 11:8
     - limit
     - 4
     - Refresh debt limit in intervals, postponed and pulled in. Static.
   * - ``SCHED_PAGE`` 0x1C0
     - 1:0
     - policy
     - 2
     - 0 open, 1 closed, 2 timeout.
   * -
     - 15:8
     - timeout
     - 32
     - Idle cycles after which the timeout policy closes a bank that has no
       queued hit.
   * - ``SCHED_WM`` 0x1C4
     - 5:0
     - wm_high
     - 30
     - Write mode is entered when this many writes can issue.
   * -
     - 13:8
     - wm_low
     - 2
     - Write mode is left when the writes that can issue fall to this
       count.
   * -
     - 21:16
     - batch_min
     - 8
     - Column commands issued in one direction before a turnaround, while
       candidates of that direction exist.
   * - ``SCHED_AGE`` 0x1C8
     - 15:0
     - age_limit
     - 1024
     - Cycles after insertion at which a queue entry becomes urgent.
   * - ``SCHED_QOS`` 0x1CC
     - 3:0, 7:4, 11:8
     - qos_thr[0] to qos_thr[2]
     - 4, 8, 12
     - The priority of a burst (0 to 3, 3 highest) is the number of
       thresholds that its AxQOS is at least.
   * - ``RH_CTRL`` 0x1D0
     - 1:0
     - resp
     - 2
     - Row-hammer response: 0 off, 1 ACT/PRE to rows at distance 1,
       2 ACT/PRE to rows at distance 1 and 2, 3 same-bank RFM.
   * -
     - 31:16
     - prob
     - 0x0100
     - An ACT is sampled with probability prob / 65535.
   * - ``RH_RAA`` 0x1D4
     - 9:0
     - raa_thr
     - 320
     - Rolling activation count at which a bank needs a forced RFM.
   * -
     - 25:16
     - raa_dec
     - 64
     - Decrement of the rolling count on every REF and RFM of the bank.
   * - ``SCRUB_CTRL`` 0x1D8
     - 0
     - scrub_en
     - 1
     - Patrol scrub enable.
   * - ``SCRUB_INT`` 0x1DC
     - 23:0
     - scrub_interval
     - 48000
     - Cycles between patrol scrub reads. The reset value covers 64 GiB in
       about 24 hours.
   * - ``DEV_THR`` 0x1E0
     - 7:0
     - dev_thr
     - 16
     - Corrected lines of one device at which it is marked failed. Zero
       disables marking.
   * - ``PWR_CTRL`` 0x1E4
     - 0
     - pd_en
     - 1
     - Idle power-down enable.
   * -
     - 1
     - sr_en
     - 1
     - Idle self-refresh enable.
   * -
     - 31:16
     - pd_idle
     - 64
     - Idle cycles of a rank before power-down entry.
   * - ``PWR_SR_IDLE`` 0x1E8
     - 23:0
     - sr_idle
     - 600000
     - Idle cycles of a rank before self-refresh entry (1 ms).

Firmware must keep ``wm_low`` below ``wm_high`` and ``wm_high`` at most 32.
Other values cannot corrupt data or break a DRAM constraint, but the
scheduling order they give is not specified.

Init
~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 12 14 12 46

   * - register
     - bits
     - field
     - reset
     - description
   * - ``INIT_CFG`` 0x188
     - 6:0
     - mrw_count
     - 0
     - Entries of the mode-register write list issued to each rank (0 to
       64).
   * -
     - 8
     - zq_en
     - 1
     - Issue ZQ calibration to each rank after the list.
   * - ``INIT_HOLD`` 0x18C
     - 19:0
     - reset_hold
     - 120000
     - Cycles that ``dfi_reset_n`` stays low after the PHY init handshake
       (200 us).
   * - ``INIT_WAIT`` 0x190
     - 19:0
     - reset_wait
     - 600000
     - Cycles from the release of ``dfi_reset_n`` to the first command
       (1 ms).

Each entry of the mode-register write list is one word laid out as
``mdn_mrw_entry_t``. The list is static and every entry resets to
0xC0000000 (an END entry).

.. list-table::
   :header-rows: 1
   :widths: 16 12 14 12 46

   * - register
     - bits
     - field
     - reset
     - description
   * - ``MRW_LIST[i]`` 0x800 + 4i
     - 31:30
     - kind
     - 3
     - 0 MRW, 1 MPC, 2 WAIT, 3 END
   * -
     - 29:16
     - rsvd
     - 0
     - Stored and ignored.
   * -
     - 15:0
     - payload
     - 0
     - Mode-register payload for MRW and MPC, cycle count for WAIT.

Device error counters
~~~~~~~~~~~~~~~~~~~~~

``DEV_CNT`` registers count corrected lines per device, for each
subchannel s and rank r. A counter rises by one for each ECC_CORRECTED line
whose reported device it is, whatever the source of the read, and saturates
at 255. Firmware can write any value, for example zero to restart a count.
A write takes precedence over an increment in the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - register
     - contents
   * - ``DEV_CNT_s_r_0`` 0x200 + 0x10(2s+r)
     - counters of devices 0 to 3 in bits 7:0, 15:8, 23:16 and 31:24
   * - ``DEV_CNT_s_r_1`` 0x204 + 0x10(2s+r)
     - counters of devices 4 to 7
   * - ``DEV_CNT_s_r_2`` 0x208 + 0x10(2s+r)
     - counters of devices 8 and 9 in bits 7:0 and 15:8

Error log
~~~~~~~~~

The error log is an eight-entry FIFO of error reports. Every decoded line
whose status is not ECC_CLEAN is reported, from host reads, fills and
scrubs. When both subchannels report in one cycle, subchannel 0 is written
first. A report that finds the log full is dropped and counted in
``ERRLOG_OVF``. The ``ERRLOG_HEAD`` registers show the oldest entry and read
as zero when the log is empty. A pop in the cycle of a push to a full log
makes room for it.

.. list-table::
   :header-rows: 1
   :widths: 16 12 14 12 46

   * - register
     - bits
     - field
     - reset
     - description
   * - ``ERRLOG_HEAD0`` 0x300, RO
     - 1:0
     - kind
     - 0
     - 1 ECC_CORRECTED, 2 ECC_UNCORR, 3 ECC_FATAL
   * -
     - 5:4
     - src
     - 0
     - 0 host read, 1 fill, 2 scrub
   * -
     - 8
     - subch
     - 0
     - subchannel
   * -
     - 12
     - rank
     - 0
     - rank
   * -
     - 19:16
     - dev
     - 0
     - device of the correction, 15 when none
   * -
     - 26:24
     - cw
     - 0
     - first codeword that was not clean
   * -
     - 31
     - valid
     - 0
     - the log is not empty
   * - ``ERRLOG_HEAD1`` 0x304, RO
     - 17:0
     - row
     - 0
     - row
   * - ``ERRLOG_HEAD2`` 0x308, RO
     - 6:0
     - col
     - 0
     - line column
   * -
     - 9:8
     - bank
     - 0
     - bank
   * -
     - 14:12
     - bg
     - 0
     - bank group
   * -
     - 31:16
     - synd
     - 0
     - syndromes of codeword cw, S1 in bits 31:24 and S2 in bits 23:16
   * - ``ERRLOG_POP`` 0x30C, W1
     - 0
     - pop
     - 0
     - Writing 1 removes the oldest entry. It has no effect on an empty
       log.
   * - ``ERRLOG_STATUS`` 0x310, RO
     - 3:0
     - count
     - 0
     - entries in the log (0 to 8)
   * - ``ERRLOG_OVF`` 0x314, RO
     - 31:0
     - overflow
     - 0
     - reports dropped because the log was full, wrapping

Event counters
~~~~~~~~~~~~~~

Every event counter is 32 bits, read-only, reset by a core reset and
wrapping. An event in the cycle of a read is not yet in the value returned.
The counters of subchannel s start at 0x400 + 0x40s and those of port p at
0x480 + 0x20p.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - offset
     - counter
     - counts, per subchannel
   * - +0x00
     - rd_cas
     - RD and RDA commands
   * - +0x04
     - wr_cas
     - WR and WRA commands
   * - +0x08
     - act
     - ACT commands, victim refreshes included
   * - +0x0C
     - pre
     - PREpb, PREab and PREsb commands
   * - +0x10
     - refresh
     - REFab and REFsb commands
   * - +0x14
     - rfm
     - RFMab and RFMsb commands
   * - +0x18
     - corrected
     - decoded lines with status ECC_CORRECTED
   * - +0x1C
     - uncorrectable
     - decoded lines with status ECC_UNCORR
   * - +0x20
     - rd_timeout
     - read timeouts
   * - +0x24
     - turnaround
     - column commands whose direction differs from the previous column
       command
   * - +0x28
     - fwd
     - reads (host and fill) forwarded from the write buffer
   * - +0x2C
     - merge
     - host write lines merged into an existing write entry
   * - +0x30
     - rh_drop
     - row-hammer samples dropped because the aggressor queue was full

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - offset
     - counter
     - counts, per port
   * - +0x00
     - rd_line
     - read line requests, out-of-range lines included
   * - +0x04
     - wr_line
     - write line requests, out-of-range lines included
   * - +0x08
     - decerr
     - read and write lines out of range
   * - +0x0C
     - wlast_mismatch
     - write bursts whose WLAST disagrees with AWLEN

Performance targets
-------------------

The top-level tests measure these targets with refresh running and report
both refresh modes. The bandwidth figures are taken in same-bank refresh
mode.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - target
     - requirement
   * - sequential bandwidth
     - A 2:1 read/write stream of sequential 64-byte lines reaches 85%
       data-bus utilization.
   * - random read bandwidth
     - Random reads over both ranks reach 90% of the bound computed from
       the programmed values. Per subchannel the bound is the smaller of
       one line every two cycles and R · min(1 / ``trrd_s``, 4 / ``tfaw``)
       lines per cycle, with R ranks.
   * - idle read latency
     - An idle page-hit read returns its first R beat within 14 cycles
       plus ``trl`` plus the PHY's delay from the first ``dfi_rddata_en``
       cycle to the first ``dfi_rddata_valid`` cycle, counted from the AR
       handshake, whether or not the rank was in power-down.
   * - night idle
     - On a trace at 10% load, each rank is in power-down for at least 90%
       of every idle gap longer than ``pd_idle``.
   * - self-refresh activity
     - Over a 100,000-cycle self-refresh window, under 5% of flop bits
       toggle.
   * - row-hammer sampling
     - Over one million activations the sampled rate is within 2% of
       ``prob`` / 65535.
   * - chipkill detection
     - Of 100,000 seeded two-device faults that corrupt every beat, at
       least 99.9% are reported uncorrectable.

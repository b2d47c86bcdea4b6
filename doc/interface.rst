=====================================
Schedar-TSN Interface Specification
=====================================

1 Design
========

Schedar-TSN is a store-and-forward, time-sensitive Ethernet switch core with a
512 KiB shared buffer of 8,192 cells and eight traffic classes per port. It
forwards by a hashed MAC/VID table with learning, identifies, filters, polices
and gates streams (802.1Qci), generates and recovers redundant streams
(802.1CB), schedules by gate control lists (802.1Qbv) with credit-based shapers
and strict priority, and drives separate express and preemptable MAC client
interfaces with a hold request (802.1Qbu). A PTP time base stamps frames on
ingress and egress. The host changes tables and gate lists under traffic
through versioned commits.

The core runs on one clock, clk, with a target of 575 MHz. Every MAC client
interface is synchronous to clk. There are two reset domains, core and host,
on that clock (section 13).

2 Ports
=======

2.1 Builds
----------

The core comes in two builds with fixed port numbers, listed below. The CPU
port is always the highest port number. MAC port p has an express receive and
transmit context (2p) and a preemptable one (2p + 1), and the CPU port has one
context (2 x CPU port), which counts as express.

==========  ===================================  ========  ======  ========
Build       MAC ports                            CPU port  Queues  Contexts
==========  ===================================  ========  ======  ========
zone        0 to 7 at 1 GbE, 8 and 9 at 10 GbE   10        88      21
backbone    0 to 3 at 10 GbE                     4         40      9
==========  ===================================  ========  ======  ========

Queue q = port x 8 + class serves one port and class. Class 7 has the highest
priority.

2.2 Top-level ports
-------------------

The top modules sdr_switch_zone and sdr_switch_backbone have the ports listed
below. NMAC is 10 in the zone build and 4 in the backbone build. Element p of
an array belongs to MAC port p.

==================  ======  ===========================  ==========================================
Port                Dir     Type                         Function
==================  ======  ===========================  ==========================================
clk                 in      logic                        core clock, 575 MHz target
rst_core_n          in      logic                        core reset, active low, asynchronous
rst_host_n          in      logic                        host reset, active low, asynchronous
rx_exp_i            in      sdr_mac_beat_t [NMAC]        express receive beats
rx_exp_tready_o     out     logic [NMAC]                 express receive ready
rx_pre_i            in      sdr_mac_beat_t [NMAC]        preemptable receive beats
rx_pre_tready_o     out     logic [NMAC]                 preemptable receive ready
tx_exp_o            out     sdr_mac_beat_t [NMAC]        express transmit beats
tx_exp_tready_i     in      logic [NMAC]                 express transmit ready
tx_pre_o            out     sdr_mac_beat_t [NMAC]        preemptable transmit beats
tx_pre_tready_i     in      logic [NMAC]                 preemptable transmit ready
hold_req_o          out     logic [NMAC]                 hold request to the MAC merge sublayer
pmac_active_i       in      logic [NMAC]                 preemption active (verified) on the port
cpu_rx_i            in      sdr_cpu_rx_beat_t            CPU to switch beats
cpu_rx_tready_o     out     logic                        CPU to switch ready
cpu_tx_o            out     sdr_cpu_tx_beat_t            switch to CPU beats
cpu_tx_tready_i     in      logic                        switch to CPU ready
axil_req_i          in      sdr_axil_req_t               AXI4-Lite requests (AW, W, B ready, AR,
                                                         R ready)
axil_rsp_o          out     sdr_axil_rsp_t               AXI4-Lite responses
irq_o               out     logic                        interrupt, level, active high
==================  ======  ===========================  ==========================================

The beat types are packed structs in sdr_pkg. Their fields are listed below,
most significant first. tready is a separate port.

=====================  ==============================================================================
Type                   Fields
=====================  ==============================================================================
sdr_mac_beat_t         tvalid, tdata[63:0], tkeep[7:0], tlast, tuser {sof, err}
sdr_cpu_rx_beat_t      tvalid, tdata[63:0], tkeep[7:0], tlast, tuser {sof, err, directed,
                       dst_mask[10:0], cls[2:0], ts_req, cookie[15:0]}
sdr_cpu_tx_beat_t      tvalid, tdata[63:0], tkeep[7:0], tlast, tuser {sof, err, src_port[3:0],
                       reason[2:0], handle_valid, handle[8:0], rx_ts[31:0]}
sdr_axil_req_t         aw_valid, aw_addr[19:0], aw_prot[2:0], w_valid, w_data[31:0], w_strb[3:0],
                       b_ready, ar_valid, ar_addr[19:0], ar_prot[2:0], r_ready
sdr_axil_rsp_t         aw_ready, w_ready, b_valid, b_resp[1:0], ar_ready, r_valid, r_data[31:0],
                       r_resp[1:0]
=====================  ==============================================================================

3 Frame interfaces
==================

3.1 Beats and framing
---------------------

Every stream interface follows AXI4-Stream. A beat is transferred in a cycle
with tvalid and tready both high. Byte k of a beat is tdata[8k+7:8k], and byte
0 is the first on the wire. Frames cross the interfaces without preamble and
without FCS. Every beat of a frame but the last has tkeep = 8'hFF. The last
beat (tlast = 1) has tkeep contiguous from bit 0 with at least one bit set.
Other tkeep patterns are not supported and give undefined frame contents.

The beat that starts a frame carries tuser.sof = 1, and no other beat does. On
receive, tuser.err on the last beat marks a frame with a bad FCS or another
MAC error. tuser.err on other beats is ignored. On transmit, tuser.err is
always 0.

The frame length L is the number of bytes from the first byte of DA to the
last byte before the FCS.

3.2 Receive
-----------

Each receive context accepts one beat per cycle. tready is low only while the
core domain is in reset, until STATUS.READY rises after it, and while the
context's own beat FIFO is full. At every port at its line rate the FIFO is
never full, so tready stays high in normal operation. Frames offered faster
than the line rate, such as runts in back-to-back cycles, fill it while their
counter events wait, and no event is lost. The MAC must not rely on tready
staying high and must hold a beat while tready is low.

After a core reset a receive context discards beats until a beat with sof = 1
arrives. A frame discarded this way whose remainder ends with tlast is
counted once as DROP_CUT. A beat with sof = 1 that arrives while a frame is
open ends the open frame, which is dropped as DROP_CUT, and starts a new
frame.

Frames of one receive context are classified in reception order. The express
and preemptable contexts of a port are independent, and the order of frames
between them, and between ports, is free.

3.3 Transmit
------------

Each transmit context presents one frame at a time. Every first beat carries
sof = 1, so a MAC that still has a frame open, because a core reset cut it,
aborts that frame when the next one starts. tvalid may drop between beats of
a frame. The budgets of the core keep such gaps from the wire at line rate,
but the MAC must tolerate them.

The transmitted frame is the received frame after the tag edits of section
8.10, padded with zero bytes to 60 bytes. The preemptable interface is
preempted by the MAC merge sublayer, which holds tx_pre_tready_i low. The
core then keeps its position and continues the same frame from the next byte
when tready returns, without refetching its head. The express interface runs
independently of the preemptable one.

3.4 CPU port metadata
---------------------

The CPU port carries metadata in tuser on the first beat of each frame. It is
ignored on other beats. The fields from the CPU are listed below.

=============  ===================================================================
Field          Meaning
=============  ===================================================================
directed       1 sends the frame to dst_mask and bypasses streams and forwarding
dst_mask       destination ports of a directed frame, bit p = port p
cls            traffic class of a directed frame
ts_req         take an egress timestamp for each copy sent on a MAC port
cookie         returned with the egress timestamp
=============  ===================================================================

The fields to the CPU are listed below. On beats other than the first they are
zero.

=============  ===================================================================
Field          Meaning
=============  ===================================================================
src_port       port the frame was received on
reason         0 FORWARD, 1 FLOOD (FDB miss), 2 PTP, 3 STATIC (static FDB hit)
handle_valid   the frame matched a stream
handle         its stream handle
rx_ts          ingress timestamp: {seconds[1:0], ns[29:0]} (section 9.4)
=============  ===================================================================

3.5 Hold and preemption active
------------------------------

hold_req_o[p] is a level, high while the list hold of the port gate engine
(section 8.6) or the overrun hold of the dispatcher (section 8.5) is high.
While it is high the MAC merge sublayer must stop preemptable transmission at
the next legal point and must not start or resume a preemptable fragment. It
keeps the rest of a stopped frame and sends it after hold_req_o falls.
pmac_active_i[p] is a level from the MAC merge sublayer that is high while
preemption is verified and active on the port. The core samples it in every
cycle, and a change affects only frames dispatched after it.

The MAC merge sublayer may take preemptable beats ahead of its wire. The
core therefore counts a preemptable frame as on the wire until its estimated
wire end (section 8.5) has passed, not until its last beat is accepted.

The MAC merge sublayer follows the fragment rules of IEEE 802.3br, clause 99.
Every fragment of a preemptable frame but the last carries at least 60 +
64 x addFragSize bytes of frame data followed by a 4-byte mCRC, and the last
fragment carries at least 60 bytes of frame data followed by the FCS.
addFragSize is a MAC merge setting from 0 to 3. A preemptable frame can
therefore be preempted only at a byte that leaves both limits met, and a frame
of fewer than 120 + 64 x addFragSize bytes is never preempted. Every fragment
costs 24 bytes of wire time besides its data (preamble or SMD, mCRC or FCS,
and the interframe gap). The overrun rule of section 8.5 assumes addFragSize
= 0.

4 Reception
===========

4.1 Parsing
-----------

The parser reads DA from bytes 0 to 5 and SA from bytes 6 to 11. A MAC address
is held as 48 bits with byte 0 in bits [47:40]. If bytes 12 and 13 are 0x8100
the frame has a C-tag, with PCP = byte 14 bits [7:5] and VID = {byte 14 bits
[3:0], byte 15}. Otherwise the frame is untagged and takes the port's PVID and
DEFAULT_PCP. Only one tag is parsed, so an S-tag (0x88A8) leaves the frame
untagged with EtherType 0x88A8.

If the two bytes after the C-tag, or after SA in an untagged frame, equal
RTAG_ETYPE, the frame carries an R-TAG of 6 bytes: the EtherType, 2 reserved
bytes and a 16-bit sequence number (most significant byte first). The two
bytes after the last tag are the frame's EtherType. A frame is a PTP frame when
that EtherType is 0x88F7.

4.2 Checks
----------

A frame that fails an ingress check is dropped before classification with
exactly one reason. The checks are made in this order, and the first that
applies gives the reason.

=====  ============  ============================================================
Order  Reason        Condition
=====  ============  ============================================================
1      MAC_ERR       tuser.err on the last beat
2      NO_CELL       no cell, or the port's cells in reception are at
                     INGRESS_LIMIT when the frame needs another
3      RUNT          L < 60
4      OVERSIZE      L > MAX_FRAME_LEN
=====  ============  ============================================================

A frame is recognised as oversize as soon as its length passes the limit, and
the rest of it is discarded up to tlast. A frame cut by a sof in mid-frame, or
discarded after a reset, is dropped as CUT (section 3.2). RX_FRAMES and
RX_BYTES count every frame that passes all checks, so each frame that ends
with tlast is counted once, either there or in one ingress drop counter.

4.3 Cells
---------

Frames are stored in cells of 64 bytes (two 256-bit beats), so a frame of L
bytes takes ceil(L / 64) cells. The cells held by frames still in reception
are counted per port, for both contexts of a MAC port together, against
INGRESS_LIMIT.

Each cell of a frame counts from the cycle it is opened until two cycles after
the context takes the frame's last beat from its beat FIFO. The FIFO holds 4
beats (2 at a 1 GbE port), so that is at most 5 cycles (3) after the last beat
was accepted, plus every cycle in which the context waits to write the buffer,
link a cell or take a cell. A cell opened before then by either context of the
port is checked with those cells still counted, so a frame that alone fits the
limit can be dropped as NO_CELL right behind another frame.

5 Forwarding
============

5.1 FDB organisation and hash
-----------------------------

The FDB holds 8,192 entries in 2,048 sets of 4 ways. An entry is keyed by
{MAC, VID}, and the set of a key is sdr_fdb_hash(mac, vid):

* form the 64-bit key K = {4'h0, VID[11:0], MAC[47:0]}, with MAC byte 0 in
  K[47:40];
* run CRC-16/CCITT-FALSE over K, most significant bit first: the register
  starts at 0xFFFF, and for i = 63 down to 0 it shifts left by one and is
  XORed with 0x1021 when its old bit 15 differs from K[i]. There is no
  reflection and no final XOR;
* the set is bits [10:0] of the result.

For example, MAC 00:1B:21:3C:4D:5E with VID 100 gives K = 0x0064001B213C4D5E,
CRC 0x9AD2 and set 0x2D2 (722). The entry index of way w of that set is
722 x 4 + w.

5.2 Lookup
----------

Each frame looks up {DA, VID}. On a hit in a valid entry of any way, the
destination mask is the entry's MASK. On a miss the frame is flooded to every
port of the build, the CPU port included. Multicast and broadcast DAs are
looked up like unicast ones, so a static entry can carry a multicast group,
and an unknown group floods. There is no VLAN membership filtering.

5.3 Learning
------------

Every frame that reaches the FDB learns, whatever its later verdict, when the
source port has LEARN_EN set and SA is not multicast (SA byte 0 bit 0 clear).
CPU-directed frames do not learn. The lookup of {SA, VID} in its set has these
outcomes:

=====================================  ===========================================================
Found                                  Action
=====================================  ===========================================================
dynamic entry with MASK = source port  AGE := 0 (refresh)
dynamic entry of another port          station move: MASK := source port only, AGE := 0
static entry                           nothing
no entry, an invalid way               new dynamic entry in the lowest invalid way, MASK = source
                                       port only, AGE = 0
no entry, no invalid way               learning fails, LEARN_FAIL of the source port counts one,
                                       IRQ_STATUS.LEARN_FAIL is set
=====================================  ===========================================================

Learning writes take effect before the next frame's lookup of the same set,
so a frame sees every learn made by the frames classified ahead of it. A
frame's own learn comes after its lookup, so a frame sent to its own new SA
floods.

5.4 Aging
---------

An aging sweep visits sets in order 0 to 2,047 and repeats, one set every
AGING_PERIOD cycles. A visit increments AGE of every valid dynamic entry in the
set and invalidates one that already had AGE = 3. A dynamic entry is
therefore removed between 3 and 4 sweeps after its last refresh. At the reset
value a sweep takes 100 s. Values from 1 to 7 act as 8, the shortest spacing
of visits that the lookup slots allow. AGING_PERIOD = 0 stops the sweep, and
the next nonzero write restarts it at the set where it stopped.

Host reads of the FDB take the slots of the sweep ahead of it, and a commit
pauses it. A visit starts at most 8 cycles after it falls due, plus 4 cycles
for each host read served ahead of it and the time a commit holds the FDB. A
visit still waiting when the next one falls due absorbs it, and the sweep then
takes AGING_PERIOD cycles longer.

5.5 Static and host entries
---------------------------

The host writes entries by index (set x 4 + way), using the hash of section
5.1. An entry placed in another set never matches. A write with STATIC = 1 and
VALID = 1 overwrites the way and invalidates every other way of the set that
holds the same {MAC, VID} as a dynamic entry. Static entries are never aged
and never replaced by learning. A write with VALID = 0 deletes the entry. The
host may also write dynamic entries, which then behave as learned ones. When
two valid entries of one set hold the same key, the lower way wins.

5.6 Destination set and class
-----------------------------

The destination set of a frame is formed in this order:

1. a CPU-directed frame takes dst_mask from its metadata;
2. otherwise a frame of a stream with SPLIT_EN takes SPLIT_MASK;
3. otherwise a PTP frame goes to the CPU port alone;
4. otherwise the frame takes the FDB mask (or floods).

The set is then limited to the ports of the build and the source port is
removed. An empty set drops the frame as NO_DEST, counted at the source port.
A frame that was already dropped in the stream branch is not counted again.

The class of a frame is cls for a CPU-directed frame, otherwise the IPV of its
stream gate interval when one is valid, otherwise PCP_CLASS of its PCP (or of
DEFAULT_PCP for an untagged frame). The reason reported to the CPU is PTP for
a PTP frame, else FLOOD on an FDB miss, else STATIC on a hit of a static
entry, else FORWARD.

CPU-directed frames bypass stream identification, stream filters, FRER and
the FDB. Other frames from the CPU port are classified like frames from a MAC
port.

6 Streams
=========

6.1 Stream identification
-------------------------

Stream identification holds 1,024 entries in 256 sets of 4 ways and a 32-entry
overflow CAM. Every frame except a CPU-directed one makes two lookups: a null
stream lookup with key (DA, VID, SOURCE = 0) and a source lookup with key (SA,
VID, SOURCE = 1). The set of a key is sdr_sid_hash(mac, vid, source), which is
bits [7:0] of the CRC of section 5.1 over K = {3'h0, SOURCE, VID, MAC}. For
example, MAC 00:1B:21:3C:4D:5E with VID 100 gives set 0xD2 for SOURCE = 0 (CRC
0x9AD2) and set 0x66 for SOURCE = 1 (K = 0x1064001B213C4D5E, CRC 0xA766).

The CAM is searched with the same keys in parallel with the sets. Within one
lookup, a set match wins over a CAM match, a lower way over a higher one and a
lower CAM index over a higher one. A DA match wins over an SA match. The
winning entry gives the frame its stream handle, and a frame without a match
has no handle and passes the stream units unchanged. The host places entries
by index with the hash and uses the CAM when a set is full. An entry placed
in a set other than the one its key hashes to never matches.

6.2 Stream filters
------------------

A frame with handle h uses stream filter h. A filter with VALID = 0 passes the
frame. Otherwise the checks below are made in order, and the first that fails
drops the frame with its reason. A dropped frame does not reach the later
checks, so it neither changes a meter nor consumes a sequence number.

=====  ==============  ==============================================================
Order  Reason          Condition
=====  ==============  ==============================================================
1      BLOCKED         the filter is in the blocked state
2      MAX_SDU         MAX_SDU > 0 and L > MAX_SDU; with BLOCK_OVERSIZE the filter
                       enters the blocked state
3      GATE_REALIGN    GATE_EN and the gate cannot give its state for rx_sched
                       (section 6.3)
4      GATE_CLOSED     GATE_EN and the gate is closed at rx_sched
5      METER           METER_EN and the meter colours the frame red, or yellow
                       with DROP_YELLOW
=====  ==============  ==============================================================

The blocked state is left only when the filter is written by a commit.

6.3 Stream gates
----------------

A stream gate runs a list of up to 64 intervals with the cycle and config
change rules of sections 8.4 and 8.7. Each interval gives the gate state and
an optional IPV. A disabled gate has the state and IPV of OPER_CTRL.

A frame meets the gate at its schedule time rx_sched, sampled at its last
beat, not at the time it reaches the gate. The gate keeps a record of its
previous, current and next state with their change times, and a frame is
evaluated against that record. When rx_sched lies before the previous change
or at or after the one after next, or the record is stale after a time step
(section 8.8), the frame is dropped as GATE_REALIGN.

To keep every ordinary frame within the record, a stream gate interval must
be at least 10,000 ns, a descriptor reaches the gate at most 4,096 cycles
(7.1 us) after its last beat, and the gate walker refreshes every record
within 2,048 cycles (3.6 us) of a change. An interval cut short at a change
time is the exception. The record keeps the interval before it until the
cut interval began 8,000 ns ago or the record ends within 4,000 ns, so its
refresh may come later. Where the cut interval and the one after it last
L < 11,100 ns together, a frame whose rx_sched lies before the cut interval
and that meets the gate L - 4,000 ns or more after its last beat may be
dropped as GATE_REALIGN.

A gate that realigns after a time step runs its oper list as if from its base
time, so the cycle that holds the new schedule time is B + k x C of the oper
list, also when that lies before the change time at which the list took over.
This holds for k < 0 as well, when the new schedule time lies before B, so the
rule of section 8.8 for port gates before their base time does not apply.
The realigned record starts at the start of the interval that holds the
schedule time of the realignment, and a frame with an earlier rx_sched is
dropped as GATE_REALIGN.

6.4 Meters
----------

Meters are two-rate, three-colour and colour-blind. A meter keeps a committed
bucket Tc and an excess bucket Te in units of 10^-6 bit, and the monotonic
time of its last update. The rates are in kbit/s, so a rate R adds exactly R x
dt units in dt ns. A frame with monotonic time t = rx_mono (sampled at its
last beat) is metered as follows:

1. dt = t - last when t > last, else 0. last := max(last, t);
2. c = Tc + CIR x dt. If c > CBS x 8 x 10^6, the excess over that is o and c
   is set to CBS x 8 x 10^6, else o = 0. Tc := c;
3. Te := min(Te + EIR x dt + (COUPLING ? o : 0), EBS x 8 x 10^6);
4. with n = L x 8 x 10^6: green if n <= Tc (Tc := Tc - n), else yellow if
   n <= Te (Te := Te - n), else red.

A red frame sets the all-red state when MARK_RED_EN is set, and in that state
every frame is red. Red frames and dropped yellow frames are dropped as
METER. A meter that becomes valid starts with both buckets full and last set
to the monotonic time at which the commit applies its write in the stream
filter unit, which lies between the commit request and commit done.

6.5 FRER
--------

FRER acts on frames with a handle that passed the stream filter, by the FRER
map entry of the handle. The steps are made in this order:

1. individual recovery with function IND, when IND_EN;
2. sequence recovery with function RCVY, when RCVY_EN;
3. sequence generation with generator GEN, when GEN_EN;
4. the tag action and the split.

A frame discarded in step 1 does not reach step 2, and a frame discarded in
either step takes no sequence number and gets no tag action or split.
Recovery uses the sequence number of the frame's R-TAG. A frame without an
R-TAG passes recovery, counts TAGLESS at the function and changes nothing
else there (no PASSED, no last-pass time, no latent count). A function with
VALID = 0 passes every frame and counts nothing. Frames discarded by recovery
are dropped as FRER_DUP (duplicate) or FRER_ROGUE (outside the history) and
counted at the ingress port. When IND and RCVY name the same function, a
frame that passes step 1 finds its own number in step 2 and is discarded
there as a duplicate.

A generator gives the frame NEXT_SEQ and increments NEXT_SEQ modulo 2^16. Two
handles may share one generator. A generated frame is transmitted with an
R-TAG holding the new number: one is inserted when the frame had none, and
the existing one is rewritten otherwise. Without GEN_EN, POP removes an
existing R-TAG on transmission. The tag action applies to every copy of the
frame.

6.6 Recovery algorithms
-----------------------

A recovery function keeps RECOV_SEQ, TAKE_ANY, a history vector of HISTORY
bits (bit i set means RECOV_SEQ - i was seen) and the monotonic time of its
last passed frame. For a frame with sequence number s, d is (s - RECOV_SEQ)
modulo 2^16 taken as a signed 16-bit number. Every passed frame counts PASSED
and sets the last-pass time to the frame's rx_mono.

The vector algorithm (MATCH = 0) decides as follows, in order:

1. TAKE_ANY: pass, RECOV_SEQ := s, history := bit 0 only, TAKE_ANY := 0;
2. d >= HISTORY or d <= -HISTORY: discard as rogue (ROGUE);
3. d <= 0: if bit -d is clear, set it and pass (OUT_OF_ORDER when d < 0);
   if it is set, discard as duplicate (DISCARDED);
4. d > 0: shift the history up by d, counting each clear bit shifted out as
   LOST, set bit 0, RECOV_SEQ := s and pass (OUT_OF_ORDER when d > 1).

The match algorithm (MATCH = 1) passes the frame and sets RECOV_SEQ := s when
TAKE_ANY is set (clearing it) or d != 0, and discards it as duplicate when d
= 0. It counts OUT_OF_ORDER when it passes with d != 1 and TAKE_ANY was clear.

Reset timeout: while TAKE_ANY is 0, a frame whose rx_mono is RESET_TIMEOUT us
or more after the last-pass time finds the function reset, as if TAKE_ANY
were set, and RESETS counts one. A frame with an rx_mono before the last-pass
time never does. A background scan also resets idle functions and counts
RESETS, within 3.6 us after the timeout, measured against the monotonic time
of its visit. A commit pauses the scan, so the bound grows by the time the
commit holds the pipeline. The scan also pauses while more than eight
recovery counter events wait in sdr_frer, which happens only when
descriptors come faster than the line rates give on average (as in the
catch-up after a commit hold), and the bound grows by that pause as well. A function
that already takes any number is not reset again, so each expiry is counted
once. The RESETS and LATENT_ERRORS that one visit finds for a function reach
the counters together.

Latent error detection runs on functions with VALID, LATENT_EN and
LATENT_PERIOD > 0. Tests fall on millisecond boundaries of the monotonic
time: the first at the LATENT_PERIOD-th boundary after the commit that wrote
the function, then at every LATENT_PERIOD-th boundary, each within 3.6 us
after it. A test forms D = (PATHS - 1) x P - X from the frames passed (P) and
discarded as duplicate (X) since the previous test, and clears both. P and X
are counted modulo 2^32. When the magnitude of D exceeds LATENT_DIFF the
function counts LATENT_ERRORS, and sdr_regs sets its LATENT_STATUS bit and
IRQ_STATUS.LATENT_ERROR. Which test period a frame that meets a test falls
into is free.

The recovery rules and the sdr_frer read-modify-write pipeline are model
checked with Murphi (make model). Both models and what they cover are listed
below.

==============  ==================================  ======================================
Model           Size                                Checks
==============  ==================================  ======================================
frer_recovery   sequence space of 8, history 1 to   vector recovery never passes a frame
                3, 9 frames, 3 paths with one       twice between two resets, match
                frame in flight each trailing by    recovery never passes its last number
                up to 2 numbers, one replay, one    again, and every run ends
                commit or timeout per run
frer_pipeline   2 functions, 2 numbers,             no state is lost between a read and
                descriptors taken in any cycle at   its write, every write is made before
                least four apart, every stage and   the next result, the scan never
                bank slot of the unit, a scan       resets a function in use, latent
                visit started in any free cycle,    counts are conserved, and a commit
                individual recovery, scan and       drains
                commit on function 0 only
==============  ==================================  ======================================

The pipeline model leaves out the FRER map, the generators, host reads and
the queue of counter events, and it starts a scan visit in any free cycle
rather than every eighth.

The recovery model found that a commit switching a function from vector to
match recovery passes again a number that vector recovery had passed out of
order (numbers 1 then 0 pass, the switch, then 0 passes once more). Match
recovery keeps no history, so no duplicate guarantee spans a change of MATCH:
a switch to vector recovery marks every history position seen, and the
guarantee of vector recovery starts at that commit.

7 Admission and queueing
========================

A classified frame that was not dropped is admitted once per destination
port, in ascending port order. The copy for port p and class c is refused,
counted against p, by the first rule that applies:

=====  ==============  ==============================================================
Order  Reason          Condition
=====  ==============  ==============================================================
1      POOL            cells in use > POOL_LIMIT
2      PORT_LIMIT      cells queued for p + ncells > EGRESS_LIMIT of p
3      CLASS_LIMIT     cells queued for (p, c) + ncells > CLASS_LIMIT c of p
4      NO_QENTRY       no free queue entry (8,192 entries in all)
=====  ==============  ==============================================================

Cells in use count every allocated cell, including frames in reception and
the spare cell that every receive context holds.
Cells queued for a port or class count ncells per admitted copy until the
copy's last beat has been read for transmission. A queue serves one port and
class, and the side (express or preemptable) is chosen at dispatch (section
8.9). A frame with no admitted copy is freed at once.

A frame's cells stay in use, and out of FREE_CELLS, until the frame is
released after the last beat of its last copy has been read. The release
passes the read engines' done reports and the release FIFOs, and it reaches
the free list only in a link RAM cycle that no link write, successor read or
allocation cache refill takes. No bound is given for this wait. Under the
traffic of the budgets those other users take about half of the link RAM
cycles on average and the releases about a tenth, so releases keep up over
time, but a single release can wait behind a burst of buffer writes and
reads. POOL may therefore still count cells of copies that have been read.

Copies enter each queue in classification order, so frames of one stream from
one receive context never reorder. Egress drops a queued copy only when it is
too long for every window of its class (section 8.5), and counts it as
NO_WINDOW at the egress port. Every accepted frame therefore reaches each port
of its destination set once or is counted in exactly one drop counter per
missing copy.

8 Transmission scheduling
=========================

8.1 Dispatch
------------

Each MAC port has an express and a preemptable dispatcher. Each serves the
classes of its side under the class map in operation and starts the head
frame of the highest eligible class. A class is eligible when its queue holds
a frame, its gate is open, its credit is not negative where its shaper is
enabled, and the head frame fits before the gate closes (section 8.5). A
preemptable frame is started only once a rest that holds it has room for
its release (section 8.5). Until then no lower class of the preemptable
side starts, and while pmac_active_i is low no lower class of the port.
Frames of one queue are sent in queue order. A head frame that is too long
for every window of its class is discarded instead (section 8.5), and the
frames behind it move up.

While pmac_active_i is low, the port starts one frame at a time, by strict
priority across both sides. While it is high, the preemptable dispatcher
starts no frame while an express frame is eligible or being fetched on the
port, or while hold_req_o is high. The CPU port has one dispatcher with strict
priority and shapers, and its gates are always open.

A dispatcher starts no frame while a higher class that it serves (of its
side, or of the port while pmac_active_i is low) has its gate open, a head
frame that is not yet dispatched, a credit that is not negative, and a fit
that is not known yet. The fit of a class becomes known when the close
search of the gate engine has found the next close of the class, or has
covered 192 ns + TX_LATENCY + 2.125 x PS_PER_BYTE ns ahead of the schedule
time. Between the commit and the takeover of a new list (section 8.7), a
close found does not count, but a change time that is known and comes first
does. A dispatcher waits this way for at most 128 cycles after the cycle in
which the gate of the higher class opens. After that it starts the highest
eligible class, so a lower class can start first when the close search is
delayed by list RAM cycles taken by others or falls back at openings of
other classes (see below). When classes of one side open in the same cycle
and each has a frame that fits, the frame of the highest class is therefore
presented first, also on the express side and while pmac_active_i is low.

A frame that waits at the opening of its class gate is presented within a
bound counted from the cycle in which the gate opens (section 8.4). The frame
must be at the head of its queue and fit before the close, its class must be
the highest eligible one on the port, no frame may be in flight on the port,
including a parked rest (section 8.5), and on the preemptable side
hold_req_o must stay low. Its first beat is then
presented at most 30 + 2E + N + A cycles after the opening, where:

* E is 11 in the zone build and 5 in the backbone build, the ports that can
  request an express first beat in one cycle;
* N is the number of list entries that start within 128 ns + TX_LATENCY +
  T(L_e) after the opening, which the close search reads one per cycle;
* A is the number of list RAM cycles taken meanwhile by the gate and hold
  walkers (one each per entry they pass), by host accesses to the port's
  list words and by the seek after a step.

The 30 + 2E cycles are the close search up to its first time to close (10),
the fit check and dispatch (6) and the path from the queue to the first beat
(14 + 2E, with the buffer port's write turn). The close search gets only list RAM cycles that no one else wants. In
the 1,024 cycles after a takeover the admin refill takes every cycle until
it ends (section 8.7), so the bound then counts from the end of the refill.
Every opening of a class on the port restarts the close search from the
entry in force, so the bound holds only while no other class of the port
opens. A class still being searched keeps the span it had covered until the
new search passes it, and when classes of the port open at entry boundaries
less than about N + 6 cycles apart, the search can fall back at each of
them and no bound holds. While a config change is pending,
a frame that does not fit before the change time waits for it (section
8.7).

8.2 Transmission time
---------------------

The transmission time of a frame is T(L_e) = ceil((L_e + 24) x PS_PER_BYTE /
1000) ns, where L_e is the edited length after the edits of section 8.10 and
padding, and 24 bytes stand for FCS, preamble and interframe gap.

8.3 Credit-based shapers
------------------------

A class with CBS_CTRL.ENABLE has a credit in bits that starts at 0. While a
frame of the class waits and its gate is open, the credit grows at
IDLE_SLOPE. The dispatch of a frame charges IDLE_SLOPE x T(L_e) - 8 x (L_e +
24), which is the send slope over the frame. With no frame waiting, a
negative credit grows at IDLE_SLOPE up to 0 and a positive credit is set to
0. The credit does not change while the class gate is closed, and it does not
grow during the T(L_e) that follows a dispatch, because the charge already
contains the growth over the frame. A shaped class that is never kept from
sending while its credit is not negative therefore sends at most IDLE_SLOPE x t
plus one frame over any window of length t. A class kept waiting, behind
higher classes or a MAC that holds tready low, gains credit meanwhile and may
then send frames back to back until the credit is spent, which is up to the
saturation given below plus one frame.

The credit is held in microbits (10^-6 bit) and saturates at -2^41 and
2^41 - 1 microbits, about 2.2 Mbit either way. A charge that would carry it
past a limit leaves it at that limit.

8.4 Gate lists
--------------

A port gate engine runs its oper list of N entries with cycle time C and base
time B, converted from PTP form to schedule time as B = (seconds x 10^9 + ns)
modulo 2^64. Cycle k starts at B + k x C. Entry 0 starts at the start of a
cycle, entry i at the start of entry i - 1 plus its INTERVAL, and an entry
ends at the start of the next one or at the end of the cycle, whichever is
first. When the intervals sum to less than C, the last entry stays in force
until the cycle ends. Entries that would start at or after the end of the
cycle are skipped. Each entry sets the eight gates to GATES.

A gate change programmed for time t takes effect in the first cycle whose
schedule time is at or after t. A disabled engine holds the gates at
OPER_CTRL.GATES and never asserts hold. After a core reset every engine is
disabled with all gates open.

8.5 Overrun prevention
----------------------

The dispatcher checks every frame against the next close of its class gate,
taken from the list including the config changes and caps of section 8.7.
The frame fits when W + T(L_e) <= close, where W is the port's wire-free
time, shared by both sides: the later of (now + the core's dispatch-to-
presentation latency of 128 ns + TX_LATENCY) and the end of the frames
already dispatched on the port. The time to close that the gate engine gives
the dispatcher may be up to 16 cycles old, so a frame within 16 cycles of the
limit may go either way. While pmac_active_i is high and a preemptable frame
may be on the wire, the express check also adds T(124), the longest part of a
preemptable frame that cannot be preempted. Once hold_req_o has been high for
T(124), the preemptable frame counts as stopped and T(124) is no longer added.

Each MAC port keeps E_p, the latest wire end of the preemptable frames
dispatched on it, and the classes of those frames. A preemptable dispatch
sets E_p to W + T(L_e). The end of the frames before the newest one (E_o) is
kept in the same way, with their classes. Every express frame dispatched
while a class is recorded and hold_req_o is low adds T(L_e) + T(0) to each
of these ends whose frames still have a class recorded. T(0) covers the
mCRC, preamble and interframe gap that a preemption adds. The class of the
newest preemptable frame is judged against E_p and the classes of the frames
before it against E_o.

A class leaves the record once every beat of its frames has been accepted,
the end that it is judged against is less than T(44) ahead of the schedule
time, every express frame dispatched before has moved the ends, and no rest
is parked. A started frame has 16 bytes of FCS and interframe gap besides
its data, so fewer than 52 bytes of frame data are then left, which the MAC
merge sublayer can neither preempt nor stop for a hold (section 3.5). No
later express frame can precede them, and their end is no longer moved.
Their time still counts in W, and the express check still adds T(124) until
E_p has passed.

An express frame that passes its own fit check is dispatched without waiting
for a preemptable frame. When a recorded class would then be on the wire
after its next close (its end plus the delay > close), the port raises its
overrun hold within four cycles of the dispatch, which is well before the
express frame's first beat, so the MAC merge sublayer stops the preemptable
frame at the point where the express frame preempts it. A close at the start
of a set-and-hold entry is exempt, because the list hold stops the frame
before it.

When hold_req_o rises, from the list or from the overrun hold, while a class
is recorded, the rest of the preemptable frames is parked. The port takes two
upper bounds of what the MAC merge sublayer still has to send, the whole
rest R up to E_p and the older part R_o up to E_o. Each is the lower of its
end - now + T(0) and the sum of T(L_e) over its frames, and the sum for the
older frames is cut to E_p - now + T(0) when a newer frame is dispatched. A
frame that was cut has sent at least 60 bytes, more than the 24 bytes that
its next fragment adds, so T(L_e) still covers what is left of it. The port
keeps the overrun hold high after the list hold falls, and the preemptable
dispatcher starts no frame meanwhile.

The rest is released, and the overrun hold falls, once the list hold is low,
no dispatch has changed the wire ends for 7 cycles and every recorded class
is open with room for the part of the rest up to the end of its own frames.
W_x is the later of now + 128 ns + TX_LATENCY and the end of the express
frames dispatched. The class of the newest frame needs W_x + R <= close and
the classes before it need W_x + R_o <= close. A class whose next close is
at the start of a set-and-hold entry needs only W_x + T(124) <= close,
because the list hold stops the rest before that close. E_p and W then
restart at W_x + R and E_o at W_x + R_o, and the classes of the rest stay
recorded through the release. The sum of the whole rest is then R and that
of the older part R_o, so a frame dispatched behind a released rest is
bounded as it was fitted.

A preemptable frame is dispatched only where a rest that holds it could be
released. While a class other than that of a preemptable head frame is
recorded, the frame is started (section 8.1) only if the rest that a park
would hold after its dispatch could be released at once with 64 ns to spare.
This holds whatever pmac_active_i shows, because it can rise while such
frames are on the wire. With R the whole rest that a park now would hold
(the lower of E_p - now + T(0) and the sum over the recorded frames, as
above) and V = now + 128 ns + TX_LATENCY + R + 64 ns, every recorded class
must be open with V <= close, and the class of the frame must have V +
T(L_e) <= close. A class whose next close is at the start of a set-and-hold
entry needs only now + 128 ns + TX_LATENCY + T(124) + 64 ns <= close. The
check also applies, with no other class recorded, while the frames before
the newest one include a frame of another class than the newest and have not
all left the record, because their bound still counts at a release. A frame
that fails the check waits until those frames leave the record. As their end
is a late bound, this can leave a wire gap ahead of it of up to about 2 x
(128 ns + TX_LATENCY) - T(44). Where no close is near, the check passes and
no gap is left.

On a list that runs unchanged, a parked rest is therefore released within
one cycle time of its park. At the point of the list cycle where the last
check passed before the park, every recorded class is open again with the
same room, and the rest is no longer than the bound of that check, because
bytes only leave it. A rest of one class is released at the point where its
first frame was dispatched, because its bound is the sum of T(L_e) over its
frames, which all fitted that window. Express frames dispatched just ahead
of that point can take the room, and the rest then waits for a later cycle.
When pmac_active_i falls, the overrun hold falls at once, and the MAC merge
sublayer may then send the rest whatever its gate shows.

While pmac_active_i is high, a preemptable frame whose gate closes at the start
of a set-and-hold entry needs only T(min(L_e, 124)) to fit, because the hold
stops the rest. ADMIN_HOLD_ADVANCE must then be at least T(124) + TX_LATENCY,
so that the MAC merge sublayer stops preemptable traffic before the close.
While a config change is pending on the port, from commit done until its
takeover or cancel, no close counts as one at the start of a set-and-hold
entry, and the frame needs its whole T(L_e).

The gate engine measures the longest window of every class in the oper list,
the longest run of consecutive entries with the gate open, joined across the
cycle end, with the entry lengths of section 8.4. It also measures the longest
such run that ends at the start of a set-and-hold entry. The measurement ends
within 1,024 cycles after each takeover, and until then, as for a gate that
never closes, every window counts as unlimited. A head frame is too long when
T(L_e) + 128 ns + TX_LATENCY + 64 ns exceeds the longest window of its class,
and, where the class is preemptable and pmac_active_i is high,
T(min(L_e, 124)) + 128 ns + TX_LATENCY + 64 ns also exceeds the longest window
that ends at a set-and-hold entry. The 64 ns cover the age of the time to
close, so a frame within 64 ns of the limit may be sent or discarded. A class
whose gate never opens keeps its frames. A too-long head frame is discarded
whatever its gate state, with no beat presented, its cells are released as
after transmission, and it is counted in DROP_NO_WINDOW of the egress port.
A list or class map change that shortens the windows applies to the frames
already queued.

A takeover of a new list (section 8.7) can leave a recorded class without
room for its part in any window, or leave the classes of a rest no window
in common. A parked rest that holds a frame dispatched before the takeover
is therefore let go when one of these has happened:

* the window measurement of the new list shows a recorded class whose part
  is too long by the rule for head frames above, with R in place of T(L_e)
  for the class of the newest frame and R_o for the other classes;
* for a rest of two or more classes, a cycle of the new list has started
  after the takeover while the rest was parked.

A rest of one class whose window has room is released as above. A rest let
go is released in the first cycle in which the list hold is low, no
dispatch has changed the wire ends for 7 cycles and every recorded class is
open, at once where a recorded class never opens in the new list, and
otherwise at the next cycle start of the new list whatever its gates show.
The port therefore sends again at most two cycle times of the new list in
schedule time after the later of the takeover and the park, or one cycle
time after the end of the window measurement, plus the wait for a list
hold. The part of such a rest that does not fit its window can be on the
wire after its class closes. Until every class of the rest has left the
record, the port raises no overrun hold, a rise of the list hold parks
nothing, and the preemptable dispatcher starts no frame.

The result seen at the ports is as follows. When the MAC starts each frame on
the wire within TX_LATENCY of its first beat and sends it at PS_PER_BYTE, and
the MAC merge sublayer follows section 3.5, no byte of a frame is on the wire
after its class gate closes or while it is closed, apart from a rest sent
after pmac_active_i fell or let go after a takeover as above, and no first
beat of a frame is presented before its class gate opened. An express frame
waits on the wire only for the preemptable fragment in progress to reach its
next legal point (section 3.5).

8.6 Hold and release
--------------------

hold_req_o is the list hold of the port gate engine or the overrun hold of
section 8.5. The list hold rises at the start of a set-and-hold entry minus
OPER_HOLD_ADVANCE, and falls at the start of a set-and-release entry minus
OPER_RELEASE_ADVANCE, each in the first cycle whose schedule time is at or
after that time, and hold_req_o follows it in the same cycle. The events
take effect one per cycle in list order, cycle after cycle, and the events
of a new list follow those of the list it replaces (section 8.7). An event
whose time falls in the cycle of the event ahead of it, or before that
event, takes effect in the cycle after it. This is the case when unequal
advances put a release ahead of an earlier hold. After the list hold falls,
hold_req_o stays high while a parked rest waits (section 8.5). The hold and
release advances may be at most 5,000 ns (a larger value returns SLVERR,
BAD_VALUE).

8.7 Config change
-----------------

A commit that latched a port or stream gate admin bank starts a config change
for it. The reference time is R = COMMIT_TIME + CONFIG_LEAD, where COMMIT_TIME
is the schedule time at commit done. The change time is Tc = B + N x C of the
new list, with N the smallest integer >= 0 for which Tc >= R. A base time in
the past, including one whose boundary falls on the commit itself, so rolls
forward by whole cycles. The new list starts with entry 0 at Tc.

The old list runs until Tc under the cycle-time extension of the old list.
Let B_j be the last boundary of the old list at or before Tc. When Tc = B_j
the old list ends there. When Tc - B_j < OPER_CYCLE_EXT, the old list does not
restart at B_j: the entry in force before B_j is stretched until Tc. Otherwise
the old cycle that started at B_j is cut at Tc. A disabled old list ends at
Tc. A boundary B_j that is reached before the change time is known, which
takes at most 140 cycles after commit done, is not stretched, and its cycle is
cut at Tc. A new list with a cycle time of 0 takes over at the later of B and
R.

From commit done until Tc, the next close of every class on a changing port is
taken as no later than Tc, so no frame dispatched under the old list is on the
wire after Tc. CONFIG_LEAD covers the longest frame at the slowest port, the
dispatch latency, the hold advance and the computation of every change.

When the new list takes over, the oper registers take the admin values,
IRQ_STATUS.GATE_CHANGE is set, and the admin bank is refilled from the new
oper list within 1,024 cycles. A hold raised by the old list falls at Tc
unless a set-and-hold entry of the new list has raised it again before Tc,
so a new list without set-and-release entries never keeps the old hold. GATE_STATUS.PENDING stays high from the commit
request until then, and writes to the bank return SLVERR (BANK_LATCHED) while
it is high. This covers every word in the bank's address range, the list
words 0 and 1 and the admin parameters. A word 1 write that is refused leaves
the holding register unchanged. GATE_CMD.CANCEL clears PENDING and the latch at once, and the old
list runs on. A cancel with no change pending has no effect.
Until PENDING falls after a takeover, each entry of the admin list reads as
the oper list before the takeover or as the new one, and entries read
separately may come from both.

A stream gate knows its change time at most 2,048 cycles after COMMIT_TIME.
The extension rule applies to every boundary B_j later than that. A boundary
B_j between COMMIT_TIME and that point may be stretched or cut (free), and one
at or before COMMIT_TIME has already started its cycle, which is cut at Tc. A
cancel of a stream gate change after COMMIT_TIME rebuilds the gate record,
and frames that meet the gate in the next 2,048 cycles may be dropped as
GATE_REALIGN (free).

A stream gate whose change time is known before Tc takes over at most 1,024
cycles after Tc, also when every stream gate changes at the same Tc. Its
admin bank reads as the new oper list from the takeover on, so its PENDING
falls at the takeover. The admin list is then copied from the oper list in
the background, one gate at a time. A write of list word 0 to the admin
bank of a stream gate whose copy has not ended holds its response until
the copy of that gate ends, at most 1,024 cycles, and a stream gate
register access that follows the write waits as long.

8.8 Time steps
--------------

A step or set of the time base moves the schedule time. Every port gate engine
then realigns to the new time, holding all its gates closed meanwhile, and
hold_req_o keeps its value until the realignment ends. The realignment ends
within 1,350 cycles of the step or set at increments up to 2 ns and within
1,850 cycles up to 4 ns, plus one cycle for each host access to the list
words of the port meanwhile.
Every stream gate record is marked stale, and the gate walker realigns all
256 gates within 32,768 cycles (57 us). A pending config change recomputes its
change time as the first boundary at or after the schedule time after the step
plus CONFIG_LEAD. A takeover is never undone by a step. When a backward step
puts the schedule time more than one cycle before the base time of the port's
oper list, its gates stay closed until one cycle before that base time. The
list then runs from entry 0 at that time, and its hold and release events keep
their advances, so a set-and-hold entry 0 raises hold_req_o its hold advance
before the gates open. STATUS.PORT_REALIGN and STATUS.STREAM_REALIGN are high
while realignment runs.

8.9 Preemptable class map
-------------------------

PREEMPT_MAP is staged and delivered to the dispatchers by the next commit,
which also sets PREEMPT_MAP_OPER. A class changes side only when no frame of
the class is in flight on either side of the port (dispatched and not fully
accepted by the MAC), so frames of one class never reorder across the two
sides. Frames already queued stay queued and leave on the new side.

8.10 Tag edits
--------------

Every transmitted copy is edited as follows:

* VLAN strip: when the egress port has VLAN_STRIP and the frame carried a
  C-tag, bytes 12 to 15 are removed;
* R-TAG pop: the 6-byte R-TAG is removed;
* R-TAG push: {RTAG_ETYPE, 16'h0000, sequence number} is inserted after the
  C-tag if one remains, otherwise after SA;
* R-TAG rewrite: the sequence number of the existing R-TAG is replaced;
* the result is padded with zero bytes to 60 bytes.

The edited length L_e is counted in TX_BYTES.

9 Time base and timestamps
==========================

9.1 Times
---------

The core keeps three times, all advanced in every cycle by the increment
{TIME_INCR_NS, TIME_INCR_FRAC}, in ns with a 32-bit fraction:

* PTP time: 48-bit seconds and 30-bit ns (0 to 10^9 - 1), with the fraction;
* schedule time: 64-bit ns, equal to (seconds x 10^9 + ns) modulo 2^64 of
  the PTP time except after a wrap of its seconds (section 9.2), with the
  same fraction;
* monotonic time: 64-bit ns that is never stepped or set.

All three start at 0 after rst_core_n. They hold 0 until the third rising
edge of clk after the core domain leaves reset (section 13.1), which is the
sixth after rst_core_n rises alone and the eighth after both pins rise
together. They have advanced by one increment after that edge, and every unit
sees the same time in the same cycle. A write of TIME_INCR_NS applies the new
increment from the fourth rising edge of clk after the one on which BVALID of
its response rises, whatever BREADY does. The times after that edge are the
first to have advanced by the new increment. The reset increment is 1.739130
ns, the period at 575 MHz. The increment must not exceed 4 ns. A larger one is
stored without an error, but the bounds of section 8 then do not apply.

9.2 Step and set
----------------

TIME_CMD.STEP adds the signed 48-bit seconds {ADJ_SEC_HI, ADJ_SEC_LO} and the
signed ns ADJ_NS to the PTP time, carrying between ns and seconds, and adds
ADJ_SEC x 10^9 + ADJ_NS to the schedule time. TIME_CMD.SET loads the PTP time
with ADJ_SEC (unsigned) and ADJ_NS and loads the schedule time to match. Both
times change in the same cycle, within 64 cycles after the write, and the
fraction is kept. Seconds wrap modulo 2^48. The monotonic time is not changed.
The schedule time counts on through a wrap of the seconds, by counting or by a
step, so it then differs from seconds x 10^9 + ns by a multiple of 2^48 x
10^9, modulo 2^64, until the next set.

9.3 Reading the time
--------------------

A read of TIME_NS returns the PTP ns and latches the seconds of the same cycle
into TIME_SEC_LO and TIME_SEC_HI. A read of SCHED_LO or MONO_LO likewise
latches the high word.

9.4 Ingress timestamps
----------------------

The ingress timestamp of a frame is the PTP time in the cycle its first beat
is accepted, minus RX_LATENCY ns of its port with a borrow from the seconds
below zero, so that it refers to the wire. It travels with the frame as {seconds[1:0], ns[29:0]} and reaches the
CPU in tuser.rx_ts. PTP timestamps therefore use the first-beat time, while
stream gates and meters use the schedule and monotonic times of the last beat
(rx_sched and rx_mono).

9.5 Egress timestamps
---------------------

A copy with ts_req that is sent on a MAC port is timestamped with the PTP time
of the cycle its first beat is accepted, plus TX_LATENCY ns of the port. The
timestamp (ns, low 32 bits of seconds) and the cookie are pushed into the
port's FIFO of 16 entries and set IRQ_STATUS.TS_READY. When the express and
the preemptable first beats of a port are accepted in the same cycle, the
express timestamp is pushed first. A timestamp that finds
the FIFO full is lost and sets TS_STATUS.OVERFLOW and IRQ_STATUS.TS_OVERFLOW.

10 Configuration and commits
============================

10.1 Kinds of configuration
---------------------------

Configuration reaches the core in three ways:

* direct registers (sections 11.3 to 11.5) take effect within 8 cycles of the
  write response, and a frame in flight may see the old or the new value;
* staged tables (FDB, stream identification, stream filters, meters, FRER map,
  generators, recovery functions) are written into the staging FIFO of their
  unit and applied by the next commit;
* admin banks (port gate and stream gate parameters and lists) and the
  PREEMPT_MAP registers are written in place, and the next commit latches and
  applies every bank written since the last one (GATE_STATUS.WRITTEN).

10.2 Commit sequence
--------------------

A write of COMMIT_CTRL.REQUEST = 1 starts a commit, which runs these steps:

1. A marker is pushed into every staging FIFO, and the written admin banks and
   class maps are latched (PENDING = 1). Entries ahead of the marker belong to
   this commit, and writes after it to the next one. STATUS.COMMIT_BUSY and
   COMMIT_STATUS.BUSY rise.
2. A commit token is inserted between two frames in the classification
   pipeline. Each unit, when the token reaches it, applies its staged entries
   up to the marker, in write order, and passes the token on. Every frame
   therefore sees all tables as before the commit or all as after it.
3. When the token leaves the last unit, the commit is done: CONFIG_VERSION
   increments, COMMIT_TIME takes the schedule time, and COMMIT_STATUS.DONE and
   IRQ_STATUS.COMMIT_DONE are set.
4. Every latched bank starts its config change (section 8.7) and the class
   maps go to the dispatchers. BUSY falls within 256 cycles of done.

A commit is done within 4,096 cycles of the request under any traffic the
budgets allow. A commit with nothing staged still runs and counts a version.
Only one commit runs at a time, and a request while BUSY is high returns
SLVERR (COMMIT_BUSY). When one commit holds several writes to one index, the
last one wins.

10.3 Dynamic state across a commit
----------------------------------

Table state that changes with traffic follows these rules when a commit
writes its entry:

* A meter keeps its bucket contents, clipped to its new burst sizes, and its
  last update time. A meter made valid by the commit starts full. Writing a
  meter clears its all-red state.
* Writing a stream filter clears its blocked state.
* A generator takes the written NEXT_SEQ.
* A static FDB write removes dynamic entries of the same key from its set.
* A recovery function that had at least one mapped handle before the commit
  keeps RECOV_SEQ, TAKE_ANY, its history and its last-pass time, whether its
  parameters, its mapped handles or both change. A shorter history drops the
  oldest bits, and a longer one marks the new positions as seen, so no
  duplicate is released. The latent error counts P and X are cleared when the
  function is written.
* A recovery function that had no mapped handle before the commit starts with
  TAKE_ANY = 1, whether or not the commit writes it. A handle is mapped to a
  function when its FRER map entry has IND_EN or RCVY_EN naming it. A
  function that a commit unmaps therefore keeps its state through that
  commit and takes any number from the next commit on. Every function reads
  TAKE_ANY = 1 from READY on until a frame passes it.
* A commit that switches a function from match to vector recovery marks every
  history position seen (section 6.6).
* Statistic counters are never cleared by a commit.

Software that wants a function to restart with take-any unmaps it in one
commit and maps it again in a later one.

10.4 Aborted commits
--------------------

A core reset while a commit is requested or running aborts it: the tables are
reset with the rest of the core domain, COMMIT_STATUS.ABORTED and
IRQ_STATUS.COMMIT_ABORTED are set, and CONFIG_VERSION restarts at 0. A host
reset never aborts a commit that was requested (section 13).

11 Register map
===============

11.1 Access rules
-----------------

The host port is AXI4-Lite with a 20-bit byte address and 32-bit data. The
core accepts one outstanding write and one outstanding read, and a read and a
write may be in progress together. Every register is 32 bits wide and 4-byte
aligned. Unused bits of a register read as zero and are ignored on write. The
AxPROT signals are ignored.

An access completes with SLVERR, and sets one sticky bit of ERR_STATUS, in
exactly these cases:

===========  ===================  ==================================================
ERR_STATUS   Effect               Case
===========  ===================  ==================================================
bit 0        none                 address not mapped in this build
bit 1        entry not staged     write to a staged table while its unit's staging
                                  FIFO already holds its maximum of data entries
bit 2        none                 write to a latched admin bank (parameters or list)
bit 3        none                 access other than ID, BUILD and STATUS while
                                  STATUS.READY is 0
bit 4        none                 write with WSTRB other than 4'hF, or write to an
                                  RO or RC register
bit 5        none                 value outside its legal range (given per field)
bit 6        no commit started    COMMIT_CTRL.REQUEST while a commit is busy
===========  ===================  ==================================================

When several cases apply, only one bit is set, taken in this order: not
ready, unmapped, bad write, then the others.
A read of a WO register returns zero with OKAY. Reads of RAM-backed tables and
counters hold the R channel until the data returns, which takes at most 64
cycles. The bound also holds while a commit applies its entries, because the
FDB, stream identification and FRER tables serve a host read between two
commit writes. Gate list words never wait for the clear of both banks after
a core reset (512 writes per port), which ends before STATUS.READY rises.

Stream filters and meters are the one exception. A read that reaches sdr_psfp
while it applies the entries of a commit waits until the commit token leaves
the unit, and the 64 cycles count from then. The wait is at most one cycle
per staged filter entry, three cycles per staged meter entry and 4 cycles
for the marker, which is 196 cycles for a commit of 64 meter entries, plus
every cycle in which sdr_frer does not take a descriptor that sdr_psfp
offers.

In the tables below, access is RO (read only), RW, WO (write only, reads zero),
RW1C (write 1 to clear) or RC (read has a side effect). Domain is core (reset by
rst_core_n) unless marked host (reset by rst_host_n only). RC registers are
read only, so a write returns SLVERR (BAD_WRITE).

11.2 Address map
----------------

The address space is divided into the following regions. Addresses not listed
are unmapped.

===================  ==============================================  ===============
Range                Contents                                        Section
===================  ==============================================  ===============
0x00000 - 0x00FFF    global control, status, time base               11.3
0x01000 - 0x012BF    port registers, 0x40 per port                   11.4
0x01800 - 0x01ABF    credit-based shapers, 0x40 per port             11.5
0x01C00 - 0x01C9F    egress timestamp FIFOs, 0x10 per MAC port       11.6
0x10000 - 0x10AFF    port counters, 0x100 per port                   11.7
0x14000 - 0x17FFF    FRER counters, 0x40 per recovery function       11.7
0x18000 - 0x1FFFF    stream filter counters, 0x40 per filter         11.7
0x20000 - 0x3FFFF    FDB, 8,192 entries of 16 bytes                  11.9
0x40000 - 0x441FF    stream identification, 1,056 entries            11.10
0x48000 - 0x49FFF    stream filters, 512 entries                     11.11
0x4C000 - 0x4DFFF    meters, 512 entries                             11.12
0x50000 - 0x51FFF    FRER map, 512 entries                           11.13
0x52000 - 0x52FFF    sequence generators, 256 entries                11.13
0x54000 - 0x54FFF    recovery functions, 256 entries                 11.13
0x60000 - 0x67FFF    stream gate parameters, 0x80 per gate           11.14
0x80000 - 0xA7FFF    port gate parameters and lists, 0x4000 per      11.15
                     MAC port
0xC0000 - 0xDFFFF    stream gate admin lists, 0x200 per gate         11.14
0xE0000 - 0xFFFFF    stream gate oper lists, 0x200 per gate          11.14
===================  ==============================================  ===============

Per-port regions exist for ports 0 to the CPU port of the build (zone 0 to 10,
backbone 0 to 4). Port gate regions and timestamp FIFOs exist for MAC ports
only. Addresses of ports beyond the build are unmapped.

11.3 Global registers
---------------------

The global registers are listed below.

=======  ==================  ======  ===========  ======  ============================================
Offset   Name                Access  Reset        Domain  Fields
=======  ==================  ======  ===========  ======  ============================================
0x0000   ID                  RO      0x53445254   \-      [31:0] "SDRT"
0x0004   BUILD               RO      see below    \-      [3:0] MAC ports, [7:4] CPU port,
                                                          [15:8] contexts, [23:16] queues
0x0008   STATUS              RO      0x00000000   core    [0] READY, [1] COMMIT_BUSY,
                                                          [2] PORT_REALIGN, [3] STREAM_REALIGN
0x0010   COMMIT_CTRL         WO      \-           core    [0] REQUEST
0x0014   COMMIT_STATUS       RW1C    0x00000000   host    [0] DONE, [1] ABORTED, [2] BUSY (RO)
0x0018   CONFIG_VERSION      RO      0x00000000   core    [31:0] completed commits, wraps
0x001C   CONFIG_LEAD         RO      see below    \-      [31:0] config-change lead in ns
0x0020   IRQ_STATUS          RW1C    0x00000000   host    [0] COMMIT_DONE, [1] COMMIT_ABORTED,
                                                          [2] HOST_ERROR, [3] LEARN_FAIL,
                                                          [4] LATENT_ERROR, [5] TS_READY,
                                                          [6] TS_OVERFLOW, [7] GATE_CHANGE,
                                                          [8] STREAM_BLOCKED
0x0024   IRQ_MASK            RW      0x00000000   host    same bits, 1 enables
0x0028   ERR_STATUS          RW1C    0x00000000   host    [0] UNMAPPED, [1] STAGE_FULL,
                                                          [2] BANK_LATCHED, [3] NOT_READY,
                                                          [4] BAD_WRITE, [5] BAD_VALUE,
                                                          [6] COMMIT_BUSY
0x0030   MAX_FRAME_LEN       RW      0x000005F2   core    [11:0] bytes without FCS, writes above
                                                          2048 store 2048
0x0034   RTAG_ETYPE          RW      0x0000F1C1   core    [15:0] R-TAG EtherType
0x0038   AGING_PERIOD        RW      0x01AC688C   core    [31:0] cycles between FDB set visits,
                                                          0 stops aging
0x003C   POOL_LIMIT          RW      0x00002000   core    [13:0] cells in use above which copies
                                                          are refused
0x0040   PCP_CLASS           RW      0x00FAC688   core    [3c+2:3c] class of PCP c
0x0044   FREE_CELLS          RO      see below    core    [13:0] cells on the free list
0x0050   TIME_INCR_FRAC      RW      0xBD37A6F5   core    [31:0] fraction of the increment, held
                                                          until TIME_INCR_NS is written
0x0054   TIME_INCR_NS        RW      0x00000001   core    [7:0] ns of the increment, a write
                                                          applies {ns, fraction}
0x0058   TIME_NS             RC      \-           core    [29:0] PTP ns, read latches seconds
0x005C   TIME_SEC_LO         RO      \-           host    [31:0] latched seconds
0x0060   TIME_SEC_HI         RO      \-           host    [15:0] latched seconds
0x0064   SCHED_LO            RC      \-           core    [31:0] schedule time, read latches high
0x0068   SCHED_HI            RO      \-           host    [31:0] latched
0x0070   ADJ_NS              RW      0x00000000   core    [31:0] signed ns of a step, ns of a set
0x0074   ADJ_SEC_LO          RW      0x00000000   core    [31:0] seconds
0x0078   ADJ_SEC_HI          RW      0x00000000   core    [15:0] seconds, signed 48-bit for a step
0x007C   TIME_CMD            WO      \-           core    [0] STEP, [1] SET
0x0080   MONO_LO             RC      \-           core    [31:0] monotonic time, read latches high
0x0084   MONO_HI             RO      \-           host    [31:0] latched
0x0088   COMMIT_TIME_LO      RC      0x00000000   core    [31:0] schedule time at the last commit
                                                          done, read latches high
0x008C   COMMIT_TIME_HI      RO      0x00000000   host    [31:0] latched
0x0100   LATENT_STATUS k     RW1C    0x00000000   core    at 0x0100 + 4k (k = 0 to 7), bit i:
                                                          latent error of function 32k + i
=======  ==================  ======  ===========  ======  ============================================

BUILD reads 0x005815AA in the zone build and 0x00280944 in the backbone build.
CONFIG_LEAD reads 40,000 (0x00009C40) in the zone build and 10,000
(0x00002710) in the backbone build.
Every receive context holds one spare cell from the free list, so FREE_CELLS
reads 8,192 less one cell per context from READY on and whenever the buffer is
idle, which is 8,171 (0x00001FEB) in the zone build and 8,183 (0x00001FF7) in
the backbone build.

The interrupt output is irq = OR over (IRQ_STATUS AND IRQ_MASK), a level. The
IRQ_STATUS bits are set by these events: COMMIT_DONE and COMMIT_ABORTED with the
matching COMMIT_STATUS bits, HOST_ERROR when any ERR_STATUS bit is set,
LEARN_FAIL on any learning failure, LATENT_ERROR when any LATENT_STATUS bit is
set, TS_READY when an egress timestamp is pushed, TS_OVERFLOW when one is lost,
GATE_CHANGE when a port or stream gate takes over a new configuration, and
STREAM_BLOCKED when a stream filter enters the blocked state.

TIME_CMD with both bits set, or with an ADJ_NS of magnitude 10^9 or more, or
a set with ADJ_NS negative, returns SLVERR (BAD_VALUE) and changes nothing.

11.4 Port registers
-------------------

Port p has registers at 0x01000 + p x 0x40, as listed below. All are in the
core domain.

===============  ==================  ======  ==========  ==============================================
Offset           Name                Access  Reset       Fields
===============  ==================  ======  ==========  ==============================================
+0x00            PORT_CTRL           RW      0x00010001  [11:0] PVID, [14:12] DEFAULT_PCP,
                                                         [16] LEARN_EN, [17] VLAN_STRIP
+0x04            PORT_LATENCY        RW      0x00000000  [15:0] RX_LATENCY ns, [31:16] TX_LATENCY ns
+0x08            INGRESS_LIMIT       RW      0x00002000  [13:0] cells held by frames in reception
+0x0C            EGRESS_LIMIT        RW      0x00002000  [13:0] cells queued for the port
+0x10 + 4c       CLASS_LIMIT c       RW      0x00002000  [13:0] cells queued for class c, c = 0 to 7
+0x30            PREEMPT_MAP         RW      0x00000000  [7:0] staged map, bit c = 1 makes class c
                                                         preemptable from the next commit
+0x34            PREEMPT_MAP_OPER    RO      0x00000000  [7:0] map delivered by the last commit
+0x38            PS_PER_BYTE         RW      see below   [15:0] wire time of one byte in ps
===============  ==================  ======  ==========  ==============================================

PS_PER_BYTE resets to 8,000 on 1 GbE ports and to 800 on 10 GbE ports and the
CPU port. On the CPU port, PREEMPT_MAP and PREEMPT_MAP_OPER read as zero and
writes to PREEMPT_MAP are ignored.

11.5 Credit-based shapers
-------------------------

The shaper of class c on port p has two registers at 0x01800 + p x 0x40 +
c x 8, as listed below.

=======  ==============  ======  ==========  ===============================================
Offset   Name            Access  Reset       Fields
=======  ==============  ======  ==========  ===============================================
+0x0     CBS_CTRL        RW      0x00000000  [0] ENABLE
+0x4     IDLE_SLOPE      RW      0x00000000  [23:0] idle slope in kbit/s
=======  ==============  ======  ==========  ===============================================

11.6 Egress timestamp FIFOs
---------------------------

MAC port p has a FIFO of 16 egress timestamps with registers at 0x01C00 + p x
0x10, as listed below.

=======  ==============  ======  ==========  ======  ===========================================
Offset   Name            Access  Reset       Domain  Fields
=======  ==============  ======  ==========  ======  ===========================================
+0x0     TS_STATUS       RW1C    0x00000000  core    [4:0] entries (RO), [8] OVERFLOW sticky
+0x4     TS_POP          RC      0x00000000  core    [31] VALID, [15:0] COOKIE; a read with
                                                     VALID = 1 pops the entry and latches it
+0x8     TS_NS           RO      0x00000000  host    [29:0] latched ns
+0xC     TS_SEC          RO      0x00000000  host    [31:0] latched seconds, low 32 bits
=======  ==============  ======  ==========  ======  ===========================================

A read of TS_POP on an empty FIFO returns zero and pops nothing. A timestamp
that finds the FIFO full is discarded and sets OVERFLOW. TS_NS and TS_SEC of a
port hold the entry popped by the last TS_POP read of that port with VALID = 1.

11.7 Counters
-------------

Every counter is 64 bits wide and read only. The low word lies at +0 and the
high word at +4. A read of the low word returns it and latches the high word of
the same counter, and the next read of +4 returns the latched word. A read of
+4 that does not follow a read of the low word of the same counter returns the
high word as it is then. The latch is host-domain state, and it is emptied
when the core domain is fenced, so that a read of +4 after a core reset returns
zero. Counters are cleared only by rst_core_n and wrap at 2^64. A counter
trails the decision that counts an event (the ingress check, the verdict of a
unit, the admission of a copy, or the last beat accepted by the MAC) by at most
512 cycles.

Port p has the counters at 0x10000 + p x 0x100 + id x 8 listed below. Ids 5 to
8 and 27 to 31 are unmapped.

===============  ==============  ==========================================================
Id               Name            Counts
===============  ==============  ==========================================================
0                RX_FRAMES       frames received that passed every ingress check
1                RX_BYTES        bytes of those frames, without FCS
2                TX_FRAMES       frames transmitted (last beat accepted by the MAC)
3                TX_BYTES        edited bytes of those frames, without FCS
4                LEARN_FAIL      failed learning attempts with this source port
8 + code         DROP_<reason>   drops with this reason (section 12), code 1 to 18
===============  ==============  ==========================================================

Recovery function r has the counters at 0x14000 + r x 0x40 + id x 8 listed
below.

===  ================  ==========================================================
Id   Name              Counts
===  ================  ==========================================================
0    PASSED            frames passed by this function
1    DISCARDED         frames discarded as duplicates
2    ROGUE             frames discarded as outside the history
3    LOST              sequence numbers shifted out of the history unseen
4    OUT_OF_ORDER      frames passed with a number other than the last + 1
5    TAGLESS           frames without an R-TAG, passed
6    RESETS            resets to take-any by the reset timeout
7    LATENT_ERRORS     latent errors detected
===  ================  ==========================================================

Stream filter f has the counters at 0x18000 + f x 0x40 + id x 8 listed below.
Ids 6 and 7 are unmapped. These are statistics. The drop counter of every drop
is the port counter of section 12. A frame reaches filter h when it carries
handle h, is not CPU-directed and was not dropped before. A filter with VALID
= 0 counts such a frame as MATCHING and PASSING.

===  ================  ==========================================================
Id   Name              Counts
===  ================  ==========================================================
0    MATCHING          frames carrying this handle that reached the filter
1    PASSING           frames passed by the filter, gate and meter
2    SDU_DROPS         frames dropped for maximum SDU or blocked
3    GATE_DROPS        frames dropped at a closed or realigning gate
4    METER_DROPS       frames dropped by the meter
5    YELLOW            frames marked yellow and passed
===  ================  ==========================================================

11.8 Tables
-----------

Table entry i of a table with 16-byte entries lies at base + i x 16 and has
four data words: word w at +4w holds data bits [32w+31:32w]. A write of word
1, 2 or 3 goes to the host holding register (three words, host domain, shared
by all tables). A write of word 0 sends {holding word 3, 2, 1, word 0} with
index i to the owner of the table. The holding register keeps its value
after the write, so entries that differ only in word 0 need one write each.
Reads return the addressed word of the entry in operation. Staged entries that
no commit has applied yet are not visible. Bits marked RO in an entry are
ignored on write.

Writes to the FDB, stream identification, stream filters, meters, FRER map,
sequence generators and recovery functions are staged and applied by the next
commit (section 10). Each unit has one staging FIFO, shared by its tables, as
listed below.

=====================  =================================  ================================
Unit                   Tables                             Data entries ahead of a commit
=====================  =================================  ================================
sdr_fdb                FDB                                64
sdr_streamid           stream identification              64
sdr_psfp               stream filters, meters             64
sdr_frer               FRER map, generators, recovery     64
=====================  =================================  ================================

Each FIFO holds 64 data entries and one marker in all, counting the entries
of a commit that is still being applied. A write that finds 64 data entries
staged since the last marker, or the FIFO full while a commit drains it,
returns SLVERR with ERR_STATUS.STAGE_FULL.

Gate lists have 8-byte entries: entry i lies at base + i x 8, word 1 goes to
the holding register and a write of word 0 writes the entry into the admin
bank at once. Gate parameters are plain registers of the admin bank. Port
gate lists have a holding register of their own, shared by all ports, which
a word 1 write with INTERVAL below 32 leaves unchanged. Stream gate lists
have a holding register of their own, shared by all stream gates, which takes
every word 1 write. A word 0 write while it holds an INTERVAL below 10,000
returns SLVERR (BAD_VALUE) and writes nothing. Both gate lists of a port read
as zero after a core reset.

11.9 FDB
--------

The FDB has 8,192 entries at 0x20000. Entry index = set x 4 + way. The fields
are listed below.

=============  ===========  ======  ===================================================
Data bits      Word.bits    Field   Meaning
=============  ===========  ======  ===================================================
[10:0]         0.[10:0]     MASK    destination ports, bit p = port p
[58:11]        0/1          MAC     MAC address, byte 0 of the address in [58:51]
[70:59]        1/2          VID     VLAN identifier
[72:71]        2.[8:7]      AGE     age, 0 to 3, written as given
[73]           2.[9]        STATIC  static entry
[74]           2.[10]       VALID   entry valid
=============  ===========  ======  ===================================================

11.10 Stream identification
---------------------------

Stream identification has 1,056 entries at 0x40000. Index 0 to 1,023 is set x
4 + way, and index 1,024 + k is overflow CAM entry k (k = 0 to 31). The fields
are listed below.

=============  ===========  =======  ==================================================
Data bits      Word.bits    Field    Meaning
=============  ===========  =======  ==================================================
[47:0]         0/1          MAC      MAC address, byte 0 in [47:40]
[59:48]        1.[27:16]    VID      VLAN identifier
[60]           1.[28]       SOURCE   0 matches DA (null stream), 1 matches SA
[63]           1.[31]       VALID    entry valid
[72:64]        2.[8:0]      HANDLE   stream handle
=============  ===========  =======  ==================================================

11.11 Stream filters
--------------------

There are 512 stream filters at 0x48000. Filter index = stream handle. The
fields are listed below.

=============  ==================  =========================================================
Word.bits      Field               Meaning
=============  ==================  =========================================================
0.[11:0]       MAX_SDU             largest frame length passed, 0 disables the check
0.[12]         BLOCK_OVERSIZE      a frame over MAX_SDU blocks the stream
0.[16]         GATE_EN             apply stream gate GATE
0.[31:24]      GATE                stream gate index
1.[8:0]        METER               meter index
1.[12]         METER_EN            apply meter METER
1.[31]         VALID               filter in use, 0 passes every frame
3.[0]          BLOCKED             RO, stream blocked; cleared when the filter is written
=============  ==================  =========================================================

11.12 Meters
------------

There are 512 meters at 0x4C000. The fields are listed below.

=============  ==================  =========================================================
Word.bits      Field               Meaning
=============  ==================  =========================================================
0.[23:0]       CIR                 committed rate in kbit/s
0.[24]         COUPLING            overflow of the committed bucket feeds the excess bucket
0.[25]         DROP_YELLOW         drop yellow frames
0.[26]         MARK_RED_EN         a red frame turns the meter to all red
0.[31]         VALID               meter in use, 0 passes every frame as green
1.[23:0]       EIR                 excess rate in kbit/s
2.[23:0]       CBS                 committed burst in bytes
3.[23:0]       EBS                 excess burst in bytes
3.[31]         MARK_RED            RO, meter is all red; cleared when the meter is written
=============  ==================  =========================================================

11.13 FRER map, generators and recovery functions
-------------------------------------------------

The FRER map has 512 entries at 0x50000, indexed by stream handle. The fields
are listed below.

=============  ==================  =========================================================
Word.bits      Field               Meaning
=============  ==================  =========================================================
0.[0]          GEN_EN              number frames with generator GEN
0.[15:8]       GEN                 sequence generator index
0.[16]         POP                 remove the R-TAG on transmission
1.[0]          IND_EN              apply individual recovery with function IND
1.[15:8]       IND                 recovery function index
1.[16]         RCVY_EN             apply sequence recovery with function RCVY
1.[31:24]      RCVY                recovery function index
2.[10:0]       SPLIT_MASK          destination ports of a split stream
2.[31]         SPLIT_EN            replace the destination set by SPLIT_MASK
=============  ==================  =========================================================

There are 256 sequence generators at 0x52000. Word 0 bits [15:0] hold
NEXT_SEQ, the number given to the next frame. A write sets it and a read
returns the live value.

There are 256 recovery functions at 0x54000. The fields are listed below.

=============  ==================  =========================================================
Word.bits      Field               Meaning
=============  ==================  =========================================================
0.[0]          VALID               function in use, 0 passes every frame
0.[1]          MATCH               0 vector recovery, 1 match recovery
0.[2]          LATENT_EN           run latent error detection
0.[13:8]       HISTORY             history length, 1 to 32 (others: SLVERR)
0.[19:16]      PATHS               number of paths for latent error detection, 2 to 15
1.[23:0]       RESET_TIMEOUT       reset timeout in us, 0 disables
2.[15:0]       LATENT_DIFF         latent error difference
2.[31:16]      LATENT_PERIOD       latent error test period in ms, 0 disables the test
3.[15:0]       RECOV_SEQ           RO, last accepted sequence number
3.[16]         TAKE_ANY            RO, function takes any number next
=============  ==================  =========================================================

A write of word 0 with VALID = 1 and HISTORY outside 1 to 32, or LATENT_EN =
1 and PATHS below 2, returns SLVERR (BAD_VALUE).

11.14 Stream gates
------------------

Stream gate g has parameters at 0x60000 + g x 0x80, an admin list at 0xC0000
+ g x 0x200 and an oper list at 0xE0000 + g x 0x200. The parameters are listed
below. The admin registers and the admin list form the admin bank of the gate.

=======  ==================  ======  ==========  ================================================
Offset   Name                Access  Reset       Fields
=======  ==================  ======  ==========  ================================================
+0x00    ADMIN_CTRL          RW      0x00000002  [0] ENABLE, [1] OPEN (state while disabled),
                                                 [4] IPV_VALID, [7:5] IPV (while disabled)
+0x04    ADMIN_LIST_LEN      RW      0x00000000  [6:0] entries, 0 to 64
+0x08    ADMIN_CYCLE_TIME    RW      0x00000000  [31:0] ns
+0x0C    ADMIN_CYCLE_EXT     RW      0x00000000  [31:0] ns
+0x10    ADMIN_BASE_NS       RW      0x00000000  [29:0] PTP ns, 10^9 and above: SLVERR
+0x14    ADMIN_BASE_SEC_LO   RW      0x00000000  [31:0] PTP seconds
+0x18    ADMIN_BASE_SEC_HI   RW      0x00000000  [15:0] PTP seconds
+0x20    OPER_CTRL           RO      0x00000002  as ADMIN_CTRL
+0x24    OPER_LIST_LEN       RO      0x00000000  as ADMIN_LIST_LEN
+0x28    OPER_CYCLE_TIME     RO      0x00000000  as ADMIN_CYCLE_TIME
+0x2C    OPER_CYCLE_EXT      RO      0x00000000  as ADMIN_CYCLE_EXT
+0x30    OPER_BASE_NS        RO      0x00000000  as ADMIN_BASE_NS
+0x34    OPER_BASE_SEC_LO    RO      0x00000000  as ADMIN_BASE_SEC_LO
+0x38    OPER_BASE_SEC_HI    RO      0x00000000  as ADMIN_BASE_SEC_HI
+0x40    GATE_STATUS         RO      0x00000000  [0] PENDING, [1] STALE, [2] WRITTEN,
                                                 [8] OPEN, [12] IPV_VALID, [15:13] IPV,
                                                 [29:24] ENTRY
+0x44    CHANGE_TIME_LO      RC      0x00000000  schedule time of the pending change,
                                                 read latches high
+0x48    CHANGE_TIME_HI      RO      0x00000000  latched (host domain)
+0x4C    GATE_CMD            WO      \-          [0] CANCEL the pending change
=======  ==================  ======  ==========  ================================================

The list entries are listed below. Entry i lies at list base + i x 8.

=============  ==================  =========================================================
Word.bits      Field               Meaning
=============  ==================  =========================================================
0.[0]          OPEN                gate open during the interval
0.[4]          IPV_VALID           frames passed in the interval take class IPV
0.[7:5]        IPV                 internal priority value (class)
1.[31:0]       INTERVAL            interval in ns, at least 10,000 (others: SLVERR)
=============  ==================  =========================================================

11.15 Port gates
----------------

MAC port p has its gate engine at 0x80000 + p x 0x4000, with the admin list at
+0x1000 and the oper list at +0x2000. The registers are listed below. The
admin registers and the admin list form the admin bank of the port.

=========  ======================  ======  ==========  ==============================================
Offset     Name                    Access  Reset       Fields
=========  ======================  ======  ==========  ==============================================
+0x000     ADMIN_CTRL              RW      0x0000FF00  [0] ENABLE, [15:8] GATES while disabled
+0x004     ADMIN_LIST_LEN          RW      0x00000000  [8:0] entries, 0 to 256
+0x008     ADMIN_CYCLE_TIME        RW      0x00000000  [31:0] ns
+0x00C     ADMIN_CYCLE_EXT         RW      0x00000000  [31:0] ns
+0x010     ADMIN_BASE_NS           RW      0x00000000  [29:0] PTP ns, 10^9 and above: SLVERR
+0x014     ADMIN_BASE_SEC_LO       RW      0x00000000  [31:0] PTP seconds
+0x018     ADMIN_BASE_SEC_HI       RW      0x00000000  [15:0] PTP seconds
+0x01C     ADMIN_HOLD_ADVANCE      RW      0x00000000  [31:0] ns
+0x020     ADMIN_RELEASE_ADVANCE   RW      0x00000000  [31:0] ns
+0x040     OPER_CTRL               RO      0x0000FF00  as ADMIN_CTRL
+0x044     OPER_LIST_LEN           RO      0x00000000  as ADMIN_LIST_LEN
+0x048     OPER_CYCLE_TIME         RO      0x00000000  as ADMIN_CYCLE_TIME
+0x04C     OPER_CYCLE_EXT          RO      0x00000000  as ADMIN_CYCLE_EXT
+0x050     OPER_BASE_NS            RO      0x00000000  as ADMIN_BASE_NS
+0x054     OPER_BASE_SEC_LO        RO      0x00000000  as ADMIN_BASE_SEC_LO
+0x058     OPER_BASE_SEC_HI        RO      0x00000000  as ADMIN_BASE_SEC_HI
+0x05C     OPER_HOLD_ADVANCE       RO      0x00000000  as ADMIN_HOLD_ADVANCE
+0x060     OPER_RELEASE_ADVANCE    RO      0x00000000  as ADMIN_RELEASE_ADVANCE
+0x080     GATE_STATUS             RO      0x0000FF00  [0] PENDING, [1] REALIGNING, [2] WRITTEN,
                                                       [3] HOLD, [15:8] GATES, [31:24] ENTRY
+0x084     CHANGE_TIME_LO          RC      0x00000000  schedule time of the pending change,
                                                       read latches high
+0x088     CHANGE_TIME_HI          RO      0x00000000  latched (host domain)
+0x08C     GATE_CMD                WO      \-          [0] CANCEL the pending change
=========  ======================  ======  ==========  ==============================================

The list entries are listed below. Entry i lies at list base + i x 8.

=============  ==================  =========================================================
Word.bits      Field               Meaning
=============  ==================  =========================================================
0.[7:0]        GATES               bit c = 1 opens the gate of class c
0.[9:8]        OP                  0 set, 1 set-and-hold, 2 set-and-release, 3: SLVERR
1.[31:0]       INTERVAL            interval in ns, at least 32 (others: SLVERR)
=============  ==================  =========================================================

A commit request returns SLVERR (BAD_VALUE) when a written admin bank with
ENABLE = 1 has a list length of 0 or a cycle time below 1,000 ns (port gate)
or 10,000 ns (stream gate).

CHANGE_TIME_LO and CHANGE_TIME_HI of a port gate give the last change time
computed, which is 0 until the first commit that latched the bank. A new
change time is computed within 140 cycles after commit done, or after the
realignment that a step causes, and a read before then returns the previous
value.

The host domain holds one CHANGE_TIME latch for all port and stream gates. A
read of CHANGE_TIME_HI returns the high word latched by the last
CHANGE_TIME_LO read of any gate, or zero after a host reset.

12 Drops
========

Every dropped frame or refused copy is counted once, in the port counter
DROP_<reason> at id 8 + code (section 11.7). Ingress and classification drops
count at the ingress port, and admission and dispatch drops at the egress
port. The drop reasons are listed below.

====  ==============  ==============  =======  ==========================================
Code  Reason          Where           Port     Condition
====  ==============  ==============  =======  ==========================================
1     MAC_ERR         ingress         ingress  tuser.err on the last beat
2     RUNT            ingress         ingress  L < 60
3     OVERSIZE        ingress         ingress  L > MAX_FRAME_LEN
4     NO_CELL         ingress         ingress  no cell, or INGRESS_LIMIT reached
5     CUT             ingress         ingress  frame cut by a sof in mid-frame, or
                                               remainder discarded after a core reset
6     MAX_SDU         stream filter   ingress  L > MAX_SDU
7     BLOCKED         stream filter   ingress  filter in the blocked state
8     GATE_CLOSED     stream gate     ingress  gate closed at rx_sched
9     GATE_REALIGN    stream gate     ingress  record stale or not covering rx_sched
10    METER           meter           ingress  red, or yellow with DROP_YELLOW
11    FRER_DUP        FRER            ingress  duplicate sequence number
12    FRER_ROGUE      FRER            ingress  number outside the history
13    NO_DEST         join            ingress  empty destination set
14    POOL            admission       egress   cells in use > POOL_LIMIT
15    PORT_LIMIT      admission       egress   EGRESS_LIMIT would be exceeded
16    CLASS_LIMIT     admission       egress   CLASS_LIMIT would be exceeded
17    NO_QENTRY       admission       egress   no free queue entry
18    NO_WINDOW       dispatch        egress   head frame too long for every window of
                                               its class (section 8.5)
====  ==============  ==============  =======  ==========================================

Host errors are not frame drops and are reported in ERR_STATUS.

13 Resets
=========

13.1 Reset sequencing
---------------------

Each reset pin is asserted asynchronously and is first synchronized to clk by
two flops. The domain's outgoing signals are then fenced for one cycle, so the
other domain ignores them, and only then is the domain's asynchronous reset
driven, from a flop. A domain therefore enters reset at most 4 rising edges
after its pin falls and leaves it 3 rising edges after its pin rises. Its fence
stays up 4 cycles longer. A reset pulse must last at least 4 clk cycles, with
clk running. When both pins are low together, both domains are reset at once,
without a fence. Each domain then leaves reset 5 rising edges after the first
pin rises or 3 after its own pin rises, whichever is later, so both leave
together when the pins rise together.

13.2 Core reset alone
---------------------

rst_core_n resets the whole core domain: every register not marked host, the
time base, the buffer and queues, every table and gate engine (disabled, all
gates open), the staging FIFOs, the latches and WRITTEN marks of the admin
banks, and all counters. A commit that was requested or running is aborted
(section 10.4). After reset the core invalidates its tables, and STATUS.READY
rises within 4,096 cycles after the domain leaves reset.

The ports behave as follows during a core reset and until READY rises:

* every rx tready is low, so no beat is taken;
* tvalid is low on every transmit interface, so a frame in transmission is
  cut and the MAC aborts it at the next sof;
* hold_req_o is low;
* the AXI4-Lite port works, and every access other than ID, BUILD and STATUS
  returns SLVERR (NOT_READY);
* irq_o follows the host-domain IRQ_STATUS and IRQ_MASK.

An access in the first cycle with READY = 1 sees every core register at its
reset value (FREE_CELLS as given in section 11.3), every table empty and
every counter at zero. The host-domain
registers keep their values, and COMMIT_STATUS.ABORTED shows an aborted
commit. After READY a receive context discards beats until the next sof
(section 3.2).

13.3 Host reset alone
---------------------

rst_host_n resets the host domain: the AXI4-Lite slave, COMMIT_STATUS,
IRQ_STATUS, IRQ_MASK, ERR_STATUS, the holding register and every read latch.
In the core domain it clears only the staged entries that no commit owns yet
(behind the last marker), the WRITTEN marks of admin banks with no change
latched, and the staged PREEMPT_MAP values, which then read as
PREEMPT_MAP_OPER. Traffic, a requested commit, the tables, gate lists, time
base and counters carry on.

From the fence until the host domain leaves reset and its fence drops, which
is at most 8 cycles after rst_host_n rises, the slave accepts no transfer:
aw_ready, w_ready and ar_ready are low, and no response is given. A transfer
in progress when the reset arrives gets no response, and the AXI4-Lite master
must be reset with the host domain. irq_o is low. The first access accepted
after the reset sees the host registers at their reset values and the core
registers unchanged. A commit that completed during the host reset is not
reported in COMMIT_STATUS, but CONFIG_VERSION and STATUS.COMMIT_BUSY show it.
A COMMIT_CTRL write that the host reset meets before its write response may
still have started its commit. On an otherwise idle slave, a request that
would be accepted has done so when the later of its AW and W handshakes came
at least 3 rising edges before the first edge that samples rst_host_n low,
and it gets its response only when that was at least 5 edges before.
CONFIG_VERSION, or STATUS.COMMIT_BUSY while the commit runs, shows which.

14 Concurrent requests
======================

Where requests meet on one address or resource, the outcome is as listed
below. "Free" means either order may occur and the reference model must
accept both.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests
     - Outcome
   * - Host write and learning on one FDB set
     - The staged write lands at the commit token. Learns by frames ahead of
       the token come first and may be overwritten, and frames behind it learn
       into the new table. Which frames are ahead is free. Learning never
       replaces a static entry.
   * - Learning and aging on one set
     - Both pass through the same slots in pipeline order, and neither is
       lost.
   * - Two frames learning one SA and VID
     - Pipeline order decides, and the later frame's port wins as a station
       move.
   * - Commit and traffic
     - Each frame sees all tables old or all new. A frame whose last beat is
       accepted after DONE sees the new set. Frames in flight between the
       request and DONE may see either.
   * - Host write to a table being committed
     - The entry lies behind the marker and belongs to the next commit. It
       returns SLVERR only when the FIFO is full.
   * - Host write to a latched admin bank
     - SLVERR (BANK_LATCHED) until PENDING clears or the change is cancelled.
   * - GATE_CMD.CANCEL and the takeover
     - A takeover at or before the cancel's write wins, and the cancel then
       has no effect.
   * - Commit request while a commit is busy
     - SLVERR (COMMIT_BUSY). The running commit goes on.
   * - Host read of an entry and a commit or a learn
     - Each word returns the entry before or after. Words read separately may
       come from different versions (free).
   * - Read and write of one register in progress together
     - The read returns the old or the new value (free).
   * - Counter read and a count event
     - The read returns the value before or after the event (free). The
       latched high word matches the low word read.
   * - TS_POP read and a timestamp push
     - The read pops the head. The push is lost only if the FIFO was full
       before the pop.
   * - Frames of one meter or recovery function back to back
     - They are processed in pipeline order, each seeing the state left by
       the previous frame.
   * - Recovery scan and a frame of the same function
     - A frame in recovery when the scan visits its function makes its own
       timeout check, and the scan leaves the function to its next visit.
       A frame whose last beat came before the timeout but that reaches
       recovery after the scan's reset finds the function reset (free).
   * - Host read of a recovery function and a frame
     - RECOV_SEQ and TAKE_ANY are returned before or after the frame (free).
   * - Two copies of a frame finishing together
     - Both complete, and the frame's cells are freed once, after the last
       copy. Which finishes first is free.
   * - Read engine and a release on one frame
     - Cells are freed only after every admitted copy has been read, never
       while a copy is being read.
   * - Express and preemptable frames before one gate close
     - Both are checked against one wire-free time, so neither is on the wire
       after the close.
   * - Config change and a frame in flight
     - The old list's closes are capped at Tc, so no frame dispatched before
       Tc is on the wire after it.
   * - Time step and a pending change
     - The change time is recomputed (section 8.8).
   * - Time step and a frame between its last beat and the stream gate
     - The frame is dropped as GATE_REALIGN or meets the gate state (free).
   * - Class map change and frames in flight
     - The class moves side only when none of its frames is in flight.
   * - Host reset and a running commit
     - The commit completes. Only entries behind its marker are cleared.
   * - Core reset and any host access
     - SLVERR (NOT_READY), except for ID, BUILD and STATUS.

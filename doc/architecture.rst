======================================
Schedar-TSN Microarchitecture
======================================

1 Design
========

Schedar-TSN stores every received frame once in a shared buffer of 8,192
cells of 64 bytes and forwards it after its last beat has arrived. A frame's
descriptor then runs through one in-order classification pipeline: stream
identification, stream filtering and policing, redundancy and the FDB lookup.
Its copies are admitted against the buffer thresholds and queued per
destination port and class. Per port, a gate engine and a scheduler choose
frames for the express and preemptable egress contexts, which read the cells
back and edit the tags on the way out.

The core has one clock, clk, targeted at 575 MHz (1.739 ns) on ASAP7 at the
slow corner, and two reset domains, core and host. All sizes live in one
configuration struct, sdr_cfg_t, with one constant per build. sdr_switch takes
it as a parameter, and sdr_switch_zone and sdr_switch_backbone fix it. The
two builds are listed below.

==========  ======================================  ========  ======  ========
Build       MAC ports                               CPU port  Queues  Contexts
==========  ======================================  ========  ======  ========
zone        8 x 1 GbE (0 to 7), 2 x 10 GbE (8, 9)   10        88      21
backbone    4 x 10 GbE (0 to 3)                     4         40      9
==========  ======================================  ========  ======  ========

2 Units
=======

The units and their traffic are listed below.

==============  ==================================================  ============================================
Unit            Holds                                               Passes on
==============  ==================================================  ============================================
sdr_ingress     receive contexts (express and preemptable per MAC   256-bit write beats, cell links and
                port, one for the CPU), parser, packer, descriptor  releases to sdr_buf; descriptors and the
                arbiter and queue                                   commit token to classification
sdr_streamid    256 sets x 4 ways and a 32-entry CAM                stream handle
sdr_psfp        512 filters, 256 stream gates with 64-entry admin   filter, gate and meter verdict, IPV
                and oper lists, 512 meters
sdr_frer        FRER map (512), 256 generators, 256 recovery        verdict, sequence number, tag actions,
                functions                                           split mask
sdr_fdb         2,048 sets x 4 ways, learning, aging                destination mask
sdr_join        order check of the two branches                     verdict with destination set and class
sdr_buf         cell store (data RAM, link RAM, free list, read     head-of-queue status, read beats
                engines) and queue manager (admission, queues,
                frame metadata, reference counts)
sdr_gcl         one gate engine per MAC port                        gate states, time to close, hold events
sdr_sched       express and preemptable dispatcher per port,        dequeue requests, hold request
                shapers, overrun check and overrun hold
sdr_egress      per context beat FIFO, tag editor, 256 to 64-bit    MAC transmit beats, timestamp requests
                unpacker
sdr_time        PTP, schedule and monotonic time, timestamp FIFOs   time to every unit, step events
sdr_regs        AXI4-Lite slave, register file, staging, commit     configuration, staged entries, commit
                engine, counter RAMs, interrupt                     request
==============  ==================================================  ============================================

Shared modules sit in their own files: sdr_pkg, the RAM wrappers sdr_ram_sp
and sdr_ram_1r1w, sdr_fifo, sdr_rr_arb, sdr_rst_sync and sdr_rst_ctrl. The
table owners step through the same modes (initialization sweep, run, drain
before a commit, commit), kept by sdr_table_mode.

3 Data flow
===========

3.1 Ingress
-----------

Each receive context takes one 64-bit beat per cycle. It parses the header,
packs beats into 256-bit words and writes each word to the buffer as soon as
it is full, so the head of a frame is stored before its tail arrives. A
context keeps one spare cell, so it never waits at a cell boundary, and takes
new cells from the allocation cache of sdr_buf. When a context opens a cell
other than the head, it writes the link of the previous cell, so every link
of a frame is in place before the frame ends.

At the last beat the context issues a descriptor (ports, head and tail cell,
cell count, length, parsed fields, timestamps, CPU metadata). The ingress
timestamp is taken at the first beat, and the schedule and monotonic times at
the last beat. A frame that fails an ingress check gets no descriptor, and its
chain of cells goes back to the free list as one release. The descriptor
arbiter serves the contexts round-robin and issues at most one descriptor or
commit token every 4 cycles into the descriptor queue (sdr_ing_descq), and a
context's frame slot is free again once its descriptor has been taken. The
queue holds 256 descriptors of 388 bits on two one-port 256 x 256 macros.
It is written and read at most once per descriptor interval each, and a read
takes the port first while the arbiter holds its descriptor for that cycle.
An empty queue passes a descriptor to its output register in the cycle it
arrives. The output keeps the interval of 4 cycles, or 5 cycles while more
than 4 descriptors are queued. The queue absorbs the backlog of a commit
hold (section 5), so the receive contexts never wait for classification at
the line rate. It is reset with the core domain, and a host reset leaves it
alone.

A context is built from three modules, listed below.

=============  ======================================================================
Module         Holds
=============  ======================================================================
sdr_ing_ctx    beat FIFO, frame tracking, oversize and cell decisions, spare cell
sdr_ing_bank   write banks of 256 bits, link queue, writes and links not yet taken
sdr_ing_frame  frame slots with parsed fields, timestamps and CPU metadata, parser,
               descriptor, release and count event of an ended frame
=============  ======================================================================

3.2 Classification
------------------

In sdr_switch every descriptor enters the stream branch and sdr_fdb in the
same cycle, and sdr_join pops one result from each, in order. Both results
are tokens or both are frames, which sdr_join asserts. The join forms the
destination set (CPU mask, split mask, CPU port for PTP, or FDB mask, then
limited to the build and without the source port) and the class (CPU class,
IPV, or the PCP map).

Every unit has four slots of each RAM per descriptor interval. A lookup, a
second lookup, a state write-back and background or commit work fit beside
each other. Background work (aging, gate walkers, recovery timeouts and latent
error tests) runs through the same read-modify-write path as frames, so it
never races them. Stream gates and meters are evaluated at the frame's last
beat time carried in the descriptor, so waits in the arbiter or behind a
commit never change a verdict.

The stream gate walker keeps every gate record ahead of the schedule time.
It runs in eight lanes, and lane k owns the 32 gates whose index modulo 8 is
k, so a gate is never in flight twice. Each lane visits its gates in turn
and advances a record once its next change has passed. An advance drops the
previous interval, so it waits until the current interval began 8,000 ns ago
or the record ends within 4,000 ns, which keeps the interval before one cut
short at a change time for the descriptors that are still older. Gates near
a change time and gates with a new change time are visited in between, and a
change time is placed in the record before Tc, so at Tc the record already
gives the new list and the takeover only sets flags. The lanes share the
record and list position RAMs, which frames leave free in three cycles of
four, and the parameter, list and change time RAMs, which the host and the
change time unit take first. Each RAM is granted to the lanes round robin,
and the reads of one advance may be granted in different cycles. A list
read granted to a lane waits one cycle in a register stage before it reaches
the list and mask RAMs, so its data returns two cycles after the grant, or
later where the host takes the list RAM in that cycle. The
takeover unit leaves the gate that a lane holds to that lane, and one
realignment job runs at a time in the lane that owns its gate.

3.3 Buffer
----------

The cell store owns the data RAM (16,384 words of 256 bits, one port, read
latency 3) and its arbiter, which grants first beats of express frames first,
then other express reads, then ingress writes, then all other reads. A write
that an express read has held back for one cycle takes the next cycle, so
writes and express reads alternate while both wait. It also owns the link RAM
with its own per-cycle arbiter, the allocation cache, the fresh-cell pointer
that hands out cells 0 to 8,191 after reset before the free list is used, the
release FIFO and one read engine per context. Read engines fetch the successor
link when they start a cell and more of the frame remains, and they read
against credits from the egress FIFO of their context, so a stalled context
simply stops reading and resumes in place. Free plus used cells equal 8,192 in
every cycle, which the cell store asserts.

The queue manager owns admission, the usage counters per port and per (port,
class), the frame metadata RAM indexed by head cell, the reference count RAM,
the queue entry RAMs (next and frame, 8,192 x 13 each, with a free-entry
cache) and head, tail and depth per queue, with a head-of-queue cache for
the scheduler. A unicast frame is released when its only copy is read. A
frame with several copies carries a reference count, and copy-done events go
through one merging read-modify-write engine that bypasses a write still in
flight.

3.4 Scheduling and egress
-------------------------

Each gate engine walks its oper list ahead of time into a queue of gate and
hold events. It compares the next event time one cycle early and registers the
result, so gates change on the programmed cycle without a 64-bit compare in
one cycle.

Event times, change times and the schedule time are unsigned 64-bit values.
Every compare between them takes its sign from the borrow of the
subtraction, so a base 2^63 ns or more past the reference time R is the
change time and the old list runs on until it. The close search takes the
sign of the modular difference, which holds for times less than 2^63 ns
apart, so the engine gives it R + 2^62 as the close cap when the change time
lies 2^62 ns or more past R. No gate or hold event takes effect in the cycle
of a time step, because its compare then mixes the stepped time with the one
before it. The realignment finds the gates and the hold level at the new
time.

The hold walker runs up to 8,192 ns ahead of the entry starts and gives an
entry every three cycles while the hold queue has room (four when the gate
walker takes the list RAM first). Each hold or release event enters the
queue in list order with its time less the advance. Four slots take the
oldest events from the queue in turn, each with its own compare. A slot
freed in one cycle is loaded in the next and its compare is known three
cycles later, so a run of events that are already due takes effect one
event per cycle. When a known change time truncates the list, the slot
events that stay valid are kept, the queue is emptied, and the hold walker
resumes past the newest kept event, or past the last event fired. It
replays from the entry in force only when neither is valid. A realignment
ends only once the hold walker has passed every entry that starts within
5,000 ns, or the queue is full, or the walker has nothing to give, so a run
right after it also finds its events queued.

The queue holds 192 events, sized for the longest run. Entries last at
least 32 ns and advances are at most 5,000 ns, so at a list change about
156 events of the new list can fall due before the last event of the old
one, and more fall due at one per 32 ns while the run drains. At a time
increment of 4 ns the run ends after 178 events, and the walker adds one
event per four cycles meanwhile, so the slots and the queue must hold 134
events when it starts. They are the new list's events up to 4,300 ns past
Tc, well within the walker's lead. At 8 ns a cycle the run is 207 events
and needs 156, and at the reset increment of 1.739 ns it is 164 events and
needs 123. Above about 8 ns a cycle the walker is slower than a list of
32 ns entries. The queue sits on nine 64 x 64 register file macros (192
events of 175 bits) behind sdr_fifo_ram, with flops in simulation. With
them the hold unit takes 22,511 cells, against 5,398 with two events in
flight on an earlier tree (``make synth SYN_TOP=sdr_gcl_port``). A walker
that gives one entry per cycle would need the one-port list RAM in every
cycle, which the gate walker, the host, the seek, the refill and the close
search share, so the queue was chosen.

For each open class the engine searches forward for the next close, one
entry per cycle, and reports the span covered so far as a lower bound until
the search ends. The time to close is marked final once it is the close
found, the change time that caps it, or at least the search span (the
longest frame plus the dispatch latency), which the search does not run
ahead of. A class that has just opened, or whose bound fell back at a
restart, is not final. From commit done until the takeover a close found is
not final either, because the extension can stretch the old cycle past it.

The express and preemptable dispatchers of a port share one wire-free time,
so frames from the two sides are never both fitted into the same gap. The
preemptable dispatcher yields while an express frame is eligible, and a
class changes side only with none of its frames in flight.

A dispatcher starts no frame of a lower class while a higher class that it
serves is open, has a head frame waiting and credit, and has a time to close
that is not final yet. Without this, classes that open together would go in
the order in which the close search delivers their times to close, which
depends on the phase of its round over the classes. The wait is counted per
class from its opening and ends after 128 cycles, which covers a search of
about a hundred entries. A search that keeps falling back at the openings of
other classes, or that gets no list RAM cycles after a takeover, therefore
never stops a lower class for longer.

The fit check is the frame-length rule of interface section 8.5, built in
full. Each queue head gets T(L_e) from a pipelined multiply when it arrives,
and a frame fits when the wire-free time plus T(L_e) is within the time to
close. The wire-free time is the later of now plus 128 ns plus TX_LATENCY and
the end of the frames already dispatched on the port. While preemption is
active, the express check adds T(124) while a preemptable frame may be on the
wire and hold has not been high for T(124). A preemptable class whose close is a set-and-hold
entry (hold_close) fits when T(min(L_e, 124)) fits, and is taken as T(124)
until its own time is known. A check that cannot finish in time counts as a
miss, so a fit is never granted on a stale time to close or a stale head.

Each class with a shaper keeps its credit in microbits, so IDLE_SLOPE
(kbit/s) times elapsed ns adds exactly. Growth is counted per class in ns in
the cycle it happens and folded into the credit by one multiplier per port,
which serves pending charges first, then classes whose growth changed kind,
then every class in turn. Growth with a frame waiting and growth without one
(which stops at zero) are kept as separate segments, at most two per class,
so the folds apply them in order. The dispatch charge IDLE_SLOPE x T(L_e) -
8 x (L_e + 24) bits is formed over five registered stages (two 12 x 19-bit
partial products), and the credit is held from the dispatch until T(L_e) has
passed, because the charge already contains the growth over the frame. A
class is eligible only with no charge pending and a folded credit that is not
negative, which may see a credit turn non-negative up to about 12 cycles late
but never loses growth.

The overrun hold (sdr_sched_guard) keeps the estimated wire end E_p of the
newest preemptable frame and the end E_o of the frames before it, each with
the mask of its classes, against the local ns clock of the wire ends. A mask
bit stays until its class has no frame in flight and its end is less than
T(44) ahead, so the bytes a MAC merge sublayer holds ahead of its wire stay
covered. It also stays while a rest is parked, through the cycle that
releases it, and from an express dispatch until that dispatch has pushed
the ends. T(44) comes from the transmission time unit, which can round 1 ns
up, so the limit is taken 1 ns lower and against the time of the cycle
before. An express dispatch pushes only the ends that still have a mask bit,
and the express check keeps T(124) until E_p has passed. Express frames are never
held back for a preemptable close. The cycle after an express dispatch has
moved the ends, eight comparators set the overrun hold when a masked class
would pass its close.

A rise of the hold with a masked class parks the time left to each end. The
guard also keeps the sum of T(L_e) over the frames of each part, cut to the
time left when a newer frame joins, and each rest is the lower of the two,
so neither the dispatch latency margin of the ends nor repeated express
pushes make a rest longer than its frames. The release adds each rest to the
express wire end and compares the whole rest against the close of the newest
class and the older part against the older classes, in four registered
stages on values that stay fixed while the rest is parked. A class whose
close is a set-and-hold entry needs room for T(124) only. A release loads
the bound sum with R and the older bound with R_o. hold_req_o is
gate_i.hold ORed with the registered overrun hold, so the pin still changes
in the cycle of the gate engine's event.

The rest check of a preemptable head runs in the guard on the same bounds.
The lower of the bound sum and the time left to E_p plus T(0) gives the
rest that a park would hold, and in four registered stages 128 ns +
TX_LATENCY + 64 ns and that rest are compared with the close of every
class, and with T(L_e) of each head added, with the close of its own class.
A head whose time is not known yet counts as the longest frame. The result
of each class is used only once no dispatch or express push has moved the
wire ends for 7 cycles, for every preemptable class while a mask bit is set,
which spaces preemptable dispatches at least 9 cycles apart. The selection
takes the result of the highest eligible preemptable class alone and starts
nothing on that side while it fails, so no lower class overtakes a class
that waits for its check. A flag marks an older part that has held a class
other than the newest, and keeps the check on until the older part leaves,
because its bound still holds that time.

The rest check applies whatever pmac_active_i shows, because frames
recorded one at a time while it is low can be parked once it rises.

The guard marks the parts recorded at a takeover (gate_i.takeover). While
such a part is recorded and the rest is parked, the window measurement of
the new list is compared with each part in the way of sdr_sched_window, and
for a rest of two or more classes gate_i.cycle_start after the takeover
counts as a cycle of the new list. Either one lets the rest go through the
normal release path with the room condition waived. The release then waits
until every recorded class is open, except where a class has a window of 0,
and at the next cycle start it goes whatever the gates show. The guard then
blocks preemptable dispatches and parks nothing until the masks are empty.

The close search of sdr_gcl covers 2.4375 x PS_PER_BYTE + 2 x TX_LATENCY +
384 ns ahead: the longest frame, the dispatch latency and the 64 ns age
margin, and again the dispatch latency, the 64 ns and T(0) plus the 264
bytes a MAC merge sublayer holds ahead of its wire for the rest check. A
class that stays open for that span therefore never holds back a switch to
it.

One tag editor serves every egress context, because at most one beat is read
per cycle. It patches the first beat of each frame in place: DA, SA and a kept
VLAN tag move by the frame's net shift, and a pushed or rewritten R-TAG is
written next to them, so every later byte keeps its read position. A context
stores the beats unchanged, one 256-bit slot per credit, and unpacks 64-bit
words from the frame's shift onwards. Each word joins the word read in its
cycle with the top six bytes of the word before. The shift, the edited length,
the cookie, the timestamp request, the address bytes that a push moves ahead of
the first slot and (on the CPU context) the CPU metadata are kept once per
frame in a side FIFO of half the slot count, because a frame of at least 60
bytes takes two beats. A slot is returned as a credit when its last word
needed has been read. A preempted frame keeps its slots and read position and
continues when tready returns.

The preemptable contexts of the 1 GbE ports keep their slots in one shared
one-port RAM (one fakeram7_256x256 macro in the zone build), because each of
them sends a word only every 37 cycles at line rate and has no latency bound.
A beat from the buffer is written at once, and in the other cycles one word is
read for one of these contexts, round-robin, when its output register is
empty. Their peak rate is one word in three cycles, and one word per cycle is
shared between all of them.

4 Unit boundaries
=================

Every interface between units is valid/ready. A transfer happens when both
are high, valid never depends on ready, and ready depends only on state, so
forks and joins form no combinational loop. Payload holds while valid is high
and ready is low. The boundaries are listed below.

=======================  ====================================================================
Boundary                 Rule
=======================  ====================================================================
free cells               sdr_buf presents the head of its allocation cache, and ingress
                         pops it with free_take only while it is valid.
write beats              {address, data} in frame order, in the RAM within 2 cycles of
                         acceptance. Address = cell x 2 + beat.
links                    {cell, next}, written when a context opens a non-head cell. A
                         descriptor is issued only after all its writes and links are
                         accepted.
releases                 {head, tail, ncells} of an already linked chain, from ingress
                         drops and from the queue manager, appended to the free list.
descriptor and token     commit_req (level) asks for a token, and the arbiter acknowledges
                         in the cycle the token is accepted.
FDB result               one per descriptor, in order. The token passes after the staged
                         entries up to the marker have been applied.
verdict                  one per classified frame, in pipeline order, with the drop flag,
                         cells, class, destination set and frame metadata.
head of queue            valid while the queue holds a frame and the head is cached. Low
                         from the cycle after a dequeue until the new head is cached.
dequeue                  {queue, context}, only while the head is valid and the context
                         idle. The context stays busy until its last beat read is issued.
read beats               one shared bus, one beat per cycle at most, with sof (metadata
                         valid) and eof. Each context has CFG.eg_fifo_beats credits,
                         returned one per beat leaving its egress FIFO.
staging                  {marker, tbl, index, data}. Ready while the unit holds fewer data
                         entries than its depth. One slot is kept for the marker. tbl
                         selects the table of a unit with several (sdr_psfp: 0 filter,
                         1 meter; sdr_frer: 0 map, 1 generator, 2 recovery function).
host reads               {tbl, index} request, exactly one response per request, in order.
counter events           one per lane and cycle, RX, TX, DROP or LEARN_FAIL. The receive
                         context lane sends only while its bank has room for two more
                         events, which stalls the contexts behind it.
stream statistics        sdr_stat_evt_t from sdr_psfp (filter counters) and sdr_frer
                         (recovery counters), at most one per source and cycle. Each set
                         bit of incr adds one to that counter of the indexed filter or
                         function, and LOST adds lost.
unit registers           sdr_ureg_req_t {write, addr, wdata} to the owner of a register
                         region (sdr_gcl for port gates, sdr_psfp for stream gates), one
                         access at a time. The owner answers with exactly one
                         sdr_ureg_rsp_t within 60 cycles: data, error (OK, LATCHED,
                         BAD_VALUE, UNMAPPED), a bad-write flag for a write to a
                         read-only register and an optional high word for the host
                         latch.
commit events            sdr_commit_evt_t pulses to the owners of admin banks: latch at
                         step 1 (written banks become pending), done at step 3 with the
                         schedule time of the commit.
bank status              sdr_bank_stat_t from each bank owner: bad_bank (a written bank
                         with ENABLE has a list length of 0 or a cycle time below the
                         minimum, so a commit request returns BAD_VALUE), realign (a
                         level) and gate_change (a pulse at every takeover).
gate state               sdr_gate_t per MAC port from sdr_gcl to sdr_sched: open gates,
                         time to close per class (a lower bound in ns, at most 16 cycles
                         old) and whether it is final, hold_close per class, the hold
                         request, the takeover and cycle start marks, and the longest
                         windows per class.
egress timestamps        sdr_ts_evt_t per MAC port from sdr_egress, one cycle after the
                         first beat of a copy with ts_req is accepted, holding the PTP
                         time of that cycle plus TX_LATENCY and the cookie. When both
                         sides of a port start in the same cycle, the preemptable event
                         follows one cycle later with the same time.
=======================  ====================================================================

Ingress and classification drops count against the ingress port and
admission drops against the egress port. Each drop is counted by the unit
that makes it.

5 Commits
=========

Host writes to the FDB, stream identification, stream filters, meters and
FRER tables enter a staging FIFO of 64 entries in the owning unit. Gate list
and gate parameter writes go straight into the admin bank of the port or
stream gate and mark it written. Class map writes are held in sdr_regs.

A commit request pushes a marker into every staging FIFO and latches the
written banks. The descriptor arbiter then places a token between two
descriptors, once the descriptor queue holds at most 4 descriptors. While
the token waits for that, the arbiter issues frames at most every 6 cycles,
so the queue drains at any offered load. Each unit, when the token reaches
its lookup stage, holds the descriptors behind it, applies its entries up to
the marker and passes the token on, so every frame sees the whole old or the
whole new configuration. When the token leaves the join the version
increments and the commit is done.

Each latched gate bank then starts a config change at the first boundary at
or after the commit time plus the config-change lead. A port gate engine
finds it with a sequential shift-subtract unit of its own.
The 256 stream gates share one change time unit, which forms R - B in
carry-save form and the remainder (R - B) mod C two bits a cycle in six
lanes, starting a gate every six cycles, so a commit of every stream gate
has all change times about 1,600 cycles after it is done. The unit keeps R
in one of four slots per commit and a slot index per gate, so a gate keeps
the R of its own commit while later commits are done. A slot is free once
every gate that took it knows its change time, and the slot of the last
commit is kept. A commit that latched a stream gate bank while no slot is
free waits in the commit engine before its token is requested (ref_wait of
the bank status), and frames flow meanwhile. Only a commit done claims a
slot, so the slot is still free when the token arrives, which sdr_psfp_gate
asserts. Until the new list's first events are known, the time to close on
a changing port is capped at the change time.

The holds of one commit with every staging FIFO full are listed below. The
FDB hold runs beside the stream branch, whose holds follow one another.

=====================  =========================================  ==============
Unit                   Cost of a staged entry                     64 entries
=====================  =========================================  ==============
sdr_fdb                2 cycles (set read before the write)       about 141
sdr_streamid           1 cycle, plus 1 per host read of its way   64 and up
sdr_psfp               1 cycle per filter, about 3 per meter      up to 196
sdr_frer               up to 11 cycles per map entry, 4 per       up to about 704
                       recovery function
=====================  =========================================  ==============

The fork stalls for the length of these holds, and the descriptors of every
port collect in the queue at up to 0.13 per cycle (backbone) or 0.10 (zone).
The queue starts a commit with at most 4 descriptors plus the one in the
arbiter, so with a stall of H cycles it holds at most 5 + 0.13 x H, and 256
entries cover H up to 1,930 cycles. The longest stall measured is given in
the known issues.

One commit runs at a time. A requested commit belongs to the core domain,
which completes it or, on a core reset, aborts it whole.

The runtime configuration (port, shaper and global registers) is held in
flops, which drive the datapath directly. Every host write to one of these
registers is also written, masked to its fields, into a shadow copy in two
256 x 32 one-port RAMs, one for the port page and the global registers and
one for the shaper page. Host reads of these registers are served from the
shadow one cycle later, so no read multiplexer is built over the
configuration flops. Registers that the core changes (version, free cells,
times, class maps, latent status, timestamp FIFO status) are read from
their sources. The port and shaper flops hold the inverted value, because
the library's flops with asynchronous reset have an inverted output only and
would otherwise each need an inverter.

6 Reset
=======

The two reset pins go through sdr_rst_ctrl. Each pin is synchronized, the
domain's outgoing signals are fenced for one cycle so the other domain ignores
them, and then the domain reset is driven from a flop. Both pins low together
reset both domains at once. After a core reset, sdr_fdb and the other table
owners invalidate their entries in a sweep, and no port takes a beat until
every sweep is done. The register shadow is written with the reset values
in one such sweep of 256 cycles. The buffer needs no sweep because of the
fresh-cell pointer. A host reset clears only the AXI4-Lite slave, host
status and the staged entries that no commit owns yet. The host fence is a
level that lasts the whole host reset. A staging FIFO drops the entries
behind its last marker in the first fenced cycle and takes no entry while the
fence is up, but its owner reads on throughout, so a commit whose markers
were pushed before the fence completes and the traffic behind its token
carries on.

7 RAMs
======

The RAMs behind the wrappers are listed below. Arrays over 4,096 bits map to
one-port ASAP7 fakeram macros without write mask.

=============================  ===============================  ======================================
RAM                            Size                             Port use
=============================  ===============================  ======================================
cell data                      16,384 x 256 (64 macros)         one access per cycle
cell link                      8,192 x 13                       own arbiter, at most 61% of cycles
frame metadata                 8,192 x about 100                enqueue write, dequeue read
reference count                8,192 x 4                        multicast frames only, read and write
                                                                alternating
queue entry next and frame     8,192 x 13 each                  one access each per enqueue and
                                                                dequeue, plus the free list on next
FDB                            4 x 2,048 x 75                   4 slots per descriptor
stream identification          4 x 256 x 71, CAM 32 x 71 flops  4 slots per descriptor
stream filters, meters         512 entries each                 4 slots per descriptor
stream gate lists              256 x 64 x 2 x 39                walker
gate records, FRER map, state   256 to 512 entries               4 slots per descriptor
descriptor queue               256 x 388 (2 macros)             one write and one read per descriptor
                                                                interval, the read first
port gate lists                per MAC port 512 x 42            walker and close search
port gate hold events          per MAC port 192 x 175 (9        one write and one read per cycle on
                               macros)                          64 x 64 register file macros
register shadow                2 x 256 x 32                     one host access per cycle, reset
                                                                sweep
counters                       344,576 bits                     one event per bank every two cycles
                                                                on one-port macros, every cycle on
                                                                64 x 64 register file macros
=============================  ===============================  ======================================

The counter RAMs hold 24 counter slots per port for its 22 port counters
(16,896 bits in the zone build), 8 counters per recovery function (131,072
bits) and 6 per stream filter (196,608 bits).

7.1 Counter banks
-----------------

Counters are kept only in RAM. A bank is one RAM of rows with one
read-modify-write pipeline. A row holds the counters that one event can
change: the frame and byte counters of a port, two drop counters of a port,
the six counters of a stream filter or the eight of a recovery function. Every
event source writes at most one event per cycle into a FIFO of its own, and the
bank serves its FIFOs round-robin, so an event changes exactly one row. The
banks are listed below, with their worst sustained rate in events per cycle at
the line rates of section 8.1.

==============  ===============================  =====  ============  =========  =========
Bank            Sources (FIFO depth)             Rows   Row           Zone bits  Worst rate
==============  ===============================  =====  ============  =========  =========
ingress         lane 0, receive contexts (8)     4 per  2 x 64        5,632      0.44
                                                 port
classification  lanes 1, 2, 4 and 5: FDB, join,  5 per  2 x 64        7,040      0.26
                sdr_psfp, sdr_frer (16 each)     port
admission 0, 1  lane 3, admission, ports of      2 per  2 x 64        1,536,     0.59
                even and odd number (16)         port                 1,280
egress          lanes 6 and up, one per port     1 per  2 x 64        1,408      0.13
                (2)                              port
stream filter   sdr_psfp statistics (16)         512    6 x 64        196,608    0.13
recovery        sdr_frer statistics (64)         256    8 x 64        131,072    0.39
==============  ===============================  =====  ============  =========  =========

The rates follow from the frame rates of section 8.1. A receive context ends at
most one frame every 11.5 cycles at 10 Gb/s, a runt included (25 wire bytes),
which gives 0.44 for the five ports of the backbone build. A descriptor, at
most 0.13 per cycle, causes at most one learning failure and one drop in
classification, one refused copy per egress port and two recovery events. The
background scan of sdr_frer adds at most one reset per passed frame. Egress
carries at most the frame rate of its port, because no egress is
oversubscribed, so a broadcast adds one event to each egress FIFO and never
several to one. The admission lane is split by port parity because a broadcast
of minimum frames with every copy refused reaches 0.98 events per cycle in the
zone build.

A bank of more than 4,096 bits sits on one-port macros behind sdr_ram_sp. It
alternates read and write cycles and takes one event every two cycles (0.5).
A bank of up to 64 rows uses sdr_ram_1r1w, which maps it to 64 x 64
two-port register file macros (flops in simulation), and takes one event per
cycle (1.0), except
that an event right behind another one of the same row waits one cycle. Every
worst rate stays below the bank's capacity with room for host reads. After a
commit hold the descriptor queue drains its backlog at one descriptor every 5
cycles, for up to about 1,900 cycles after a backlog of 130 descriptors. The
two events per descriptor then reach the classification bank at 0.4 per
cycle against its 1.0, and the recovery bank at 0.4 per cycle against its
0.5. That leaves one recovery bank slot in ten free, more than the one in 16
that a waiting host read takes, so no FIFO grows during the catch-up. The
recovery bank also takes the reset scan of every idle function and the
LATENT_ERRORS events. sdr_frer queues its events in a statistics FIFO of 16
entries and sends at most one every two cycles, the bank's rate. Its scan
pauses while more than eight events wait and sends the RESETS and LATENT_ERRORS of one visit as one event. The recovery FIFO of the
bank keeps 64 entries for host-read stalls, on a register file macro behind
sdr_fifo_ram, which keeps the head word in a register so that a pop and the
read of the next word share one cycle. Every FIFO asserts that it is
never full when an event arrives.

The pipeline reads the row (stage 1), adds the low 32 bits of every counter
(stage 2) and the high 32 bits with the carry (stage 3), and writes the row
back. A one-port bank writes in the next write cycle. A row read while the
previous event of the same row has not been written takes that event's result
from the write register (same-address bypass). A host read takes the next
read slot when no event waits, or at once after it has waited 16 cycles, so
it returns within 40 cycles. A counter trails its event by at most 512
cycles. The longest wait is in the recovery bank, where 80 events (the
statistics FIFO of sdr_frer and the bank FIFO) drain at one every two cycles
with host reads between them.

After a core reset every bank writes zero into each row, one per cycle, before
STATUS.READY rises (512 cycles for the stream filter bank).

8 Budgets
=========

8.1 Bandwidth and rates
-----------------------

The worst case for cell packing is a 65-byte client frame: 3 beats for 89
wire bytes with FCS, preamble and gap, or 42.1 M beats/s per 10 Gb/s
direction. The worst frame rate is a 60-byte frame, 84 wire bytes, or 14.88 M
frames/s per 10 Gb/s. The CPU port counts as a 10 GbE port, so the backbone
build carries 50 Gb/s and the zone build 38 Gb/s in each direction. The
targets at 575 MHz are listed below.

=================================  =============  =================  =================
Resource                           Capacity       Backbone demand    Zone demand
=================================  =============  =================  =================
buffer port, beats/s               575 M          421 M (73%)        320 M (56%)
classification, descriptors/s      143.75 M       74.4 M (52%)       56.5 M (39%)
link RAM, operations/s             575 M          351 M (61%)        267 M (46%)
queue entry next RAM, ops/s        575 M          298 M (52%)        226 M (39%)
queue entry frame RAM, ops/s       575 M          149 M (26%)        113 M (20%)
reference count engine, updates/s  287.5 M        at most 74.4 M     at most 56.5 M
counter bank on macros, events/s   287.5 M        224 M (78%)        190 M (66%)
=================================  =============  =================  =================

The buffer path carries 256 bits x 575 MHz = 147.2 Gb/s. The link RAM
figure counts five operations per 65-byte frame (two cache refills, one link
write, one successor read, one release) at 14.05 M frames/s per 10 Gb/s. The
queue entry figures count four operations on the next RAM and two on the
frame RAM per copy, and copies are bounded by the egress frame rate because
no egress is oversubscribed.

Transmit MACs that take beats ahead of the wire let every express read engine
request in every cycle for as long as its credits and the MAC's own buffer
last. Writes are therefore not left to the port's idle cycles. An ingress
write waits at most one cycle at the buffer port, so writes get at least every
second cycle (287.5 M/s) against at most 210.5 M/s in the backbone build, and
so do express reads. The write merge of sdr_ingress serves the contexts round
robin from a FIFO of 2 writes, so a context's write is taken at most 2n + 3
cycles after it is offered, where n is the number of other contexts with a
write waiting. At line rate at most one context of a 1 GbE port has a write
waiting, because the two contexts of a port end words at least 20 byte times
(92 cycles) apart. Meanwhile a 10 GbE context fills its second bank and
rx_fifo_beats beats, and a 1 GbE context (one bank) its rx_fifo_beats_1g
beats, at 3.68 and 36.8 cycles a beat, before tready falls. The wait bounds
and these times are listed below.

=========  ==================  ===========  ============  ==============
Build      Other contexts (n)  Write wait   10 GbE cover  1 GbE cover
=========  ==================  ===========  ============  ==============
backbone   8                   19 cycles    29 cycles     -
zone       12                  27 cycles    29 cycles     73 cycles
=========  ==================  ===========  ============  ==============

8.2 Latency
-----------

The target for a 64-byte express frame on an idle path is at most 64 cycles
from last beat in to first beat out. Its split is listed below.

=============================================  ======
Stage                                          Cycles
=============================================  ======
ingress, last beat to descriptor queue output  7
stream branch (6 + 8 + 6), FDB in parallel     20
join, admission, enqueue, head cache valid     6
select and dequeue                             3
read engine, port arbitration, RAM, mux        7
edit, unpack, output register                  5
total                                          48
=============================================  ======

From an eligible express queue to its first beat takes at most 15 cycles
alone, plus one cycle for a write that goes first. When E express first beats
are requested in one cycle, held writes take at most every second cycle, so
the last one takes at most 14 + 2E cycles. E is 11 in the zone build (ten MAC
ports and the CPU port) and 5 in the backbone build, giving 36 and 24 cycles.
A queue whose class gate has just opened becomes eligible only once the close
search covers its head frame, and Interface Specification section 8.1 bounds
that case from the opening.
A minimum fragment at 10 GbE (64 bytes plus 8 bytes of preamble) lasts 57.6 ns
or 33 cycles, so an express frame behind a preemptable one waits less than the
minimum fragment plus 16 cycles.

8.3 Descriptor age
------------------

A descriptor reaches the stream gate stage at most 4,096 cycles after its last
beat. That covers the ingress stage (7 cycles), a full arbiter round of 21
contexts at the spacing of a waiting token (126 cycles), a full descriptor
queue drained at one descriptor every 5 cycles (1,280 cycles) and the holds
of one commit on the stream branch, which the staging depths bound to about
1,000 cycles (section 5). A commit token enters the queue only behind at
most 4 descriptors, so a descriptor never waits for the holds of two
commits. The minimum stream gate interval of 10,000 ns and the walker round
of 2,048 cycles both exceed the bound.

9 Timing
========

At the slow corner a 32-bit add takes about 1.1 ns and a 16 x 16 multiply
about 1.5 ns, against 1.739 ns. These paths are pipelined by design: the
64-macro read multiplexer, the time accumulators, every 64-bit time compare,
the CAM compare and priority encode, the 4-way FDB and stream compares with
the learning way choice, the meter multiply, the transmission-time multiply
(made when a queue head changes), the buffer port arbiter over up to 42
requestors and the descriptor arbiter. No divide operator is used on signals.
A change time is a remainder formed by shift and subtract, one bit a cycle
for a port gate and two bits a cycle in each lane for stream gates.

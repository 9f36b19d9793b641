Hunedoara-SCL Architecture
==========================

Hunedoara-SCL decodes each slot's PDCCH candidates during the following slot. The
soft bits of slot k stream into one half of a ping-pong CCE store while the other
half, with slot k-1, is read by the decode side. At the strobe that ends slot k the
halves swap and the scheduler turns the slot k table into a list of distinct decode
jobs. A job whose CCEs carry too little energy is retired at once. Every other job
gets its code built and its rate recovered, two CRC-aided SCL engines with list size
8 decode the jobs, and the result writer puts descriptors and status records into
rings in system memory. Everything runs on one 333 MHz clock with one reset, so
there is no clock-domain crossing.

What the block does at its ports is specified in Hunedoara-SCL Interface, and the
decoding algorithm in Hunedoara-SCL Decoder.

Block diagram
-------------

::

                  +------------+      +-----------------------+
   s_axis ------->| hnd_ingest |----->| CCE store, 2 halves   |
                  +------------+      +-----------------------+
                     ^     |                     |
        turn_start,  |     | valid map,          | decode-half reads
        swap         |     v energy rows         v
                  +-----------+ job  +----------+ cjob +-------------+
   slot_strobe -->| hnd_sched |----->| hnd_code |----->| hnd_ratercv |
                  +-----------+      +----------+      +-------------+
                     ^   |   ^                                |
       active bank   |   |   | retire                         | channel-buffer
                     |   |   |                                v loads
   apb ---->+---------+  |   |                     +---------------------+
   irq_o <--| hnd_csr |  |   |                     | hnd_scl (1 or 2)    |
            +---------+  |   |                     |   hnd_pmsort        |
                 ^       |   |                     |   hnd_pathmem       |
                 |       v   |                     |   hnd_crc           |
                 |    +------------+    results    +---------------------+
                 +----| hnd_result |<----------------------+
            events    +------------+
                            |
                            v
                          m_axi (descriptors, status records)

The scheduler sends status records to ``hnd_result``, gets retires back and also sees
which engine results have been offered. Its abort pulse goes to ``hnd_code``,
``hnd_ratercv`` and the engines. ``hnd_csr`` holds the registers and both
configuration banks, drives the active bank and the control fields to the other units
and collects their events.

Units
-----

=================  ========================================================================
Unit               Job
=================  ========================================================================
``hnd_ingest``     Writes stream beats into the ingest half at {TUSER, beat}, keeps a valid
                   bit and an energy per CCE, checks framing, and seals and swaps the
                   halves.
``hnd_sched``      Runs the slot turn, walks and validates the table, merges duplicate
                   requests into a job table, screens new jobs by CCE energy, orders jobs
                   in bucket lists and keeps up to 16 in flight, aborts at a turn and
                   issues status records in table order.
``hnd_code``       Derives N and the rate-matching mode for (K, E), scans the reliability
                   ROM into an info mask and caches code descriptors.
``hnd_ratercv``    Reads a job's CCEs, undoes the rate matching in a combine buffer,
                   sub-block deinterleaves and loads a free channel buffer of an engine.
``hnd_scl``        Fast-SSCL list decoder, L = 8, 64 f/g PEs, Rate-0, Rate-1, REP and SPC
                   nodes, one per engine like the three units below.
``hnd_pmsort``     Best 8 of 16 candidates with the fixed tie rule, three stages.
``hnd_pathmem``    Pointer tables for lazy copy of the LLR and partial-sum memories.
``hnd_crc``        Per-path CRC24C syndromes, early-termination checks, the final check of
                   8 RNTIs and the PBCH on 8 paths, and payload extraction.
``hnd_result``     Margin threshold, descriptor and status writes over AXI4 through a
                   command queue and burst tracker, ring indices, and the retire of each
                   job after its write responses.
``hnd_csr``        APB4 registers, shadow and active banks with copy on commit, interrupt
                   and counters.
``hnd_csr_mstop``  Static register file of class boundaries, stop tables, gate and screen
                   thresholds, and the engines' shared read port.
=================  ========================================================================

The scheduler is split into ``hnd_sched_walk`` (table walk and validation),
``hnd_sched_jobs`` (job table, buckets and dispatch) and ``hnd_sched_rob`` (status
reorder buffer). ``hnd_csr`` keeps both configuration banks in ``hnd_csr_bank``,
``hnd_result`` hands the W channel to ``hnd_result_beats``, and ``hnd_fifo`` is the
flop FIFO of ``hnd_result`` and ``hnd_crc_fetch``. The modules of an engine are listed
under Decoding engine.

``hnd_csr`` forwards each APB transfer to ``hnd_csr_mstop`` as a plain request
(``reg_req_t``). The file answers in the access phase from its own flops
(``reg_rsp_t``), and ``hnd_csr`` ORs the answer into its registered read data and
PSLVERR. The file is written only while STATUS.CFG_IDLE is set. Its stop tables and
gate thresholds reach the engines through the read port, and its screen thresholds
and class boundaries reach ``hnd_sched`` as plain wires.

The one RAM, the CCE store, sits behind ``hnd_ram_1p`` and the reset synchronizer
behind ``hnd_rst_sync``. Types, widths, record layouts and register offsets come from
``hnd_pkg``. The constant tables and the reliability ROM are in ``hnd_tables.sv``,
which ``scripts/gen_tables.py`` generates from py3gpp.

Job flow
--------

Take an entry on carrier 0 with AL4 at first CCE 8 and sizes 40 and 60 selected. The
walk issues two requests, {0, 8, AL4, 40} and {0, 8, AL4, 60}, and looks each up in
the 64-job table by a parallel compare. A request whose key another entry already
named merges into that job. Any other allocates a new job, which is screened by the
energy of its CCEs (CCE-energy pre-screening). After the walk one pass over the job
table retires the screened jobs and puts every other job into one of 20 bucket lists
(4 priorities x 5 aggregation levels). Dispatch takes the head of the first non-empty
bucket, so no part of the ordering is a search.

``hnd_code`` finds N = 512 and puncturing for both jobs (E = 432) and builds their
info masks or finds them in its cache. ``hnd_ratercv`` reads seven words each at store
addresses CCE_BASE + 8 to CCE_BASE + 11 and loads the recovered LLRs into a free
channel buffer of the engine with more free buffers (engine 0 on a tie). The engine
offers zero or more match beats and one done beat. ``hnd_result`` writes a descriptor
for every accepted match and retires the job once every burst issued before its done
beat, on either ring, has its write response. A slot end waits the same way, so one
count of outstanding bursts serves both, at the cost of a retire sometimes waiting for
a burst of another job. The retire clears the pending bits of every entry that names
the job, and the status record of the oldest entry leaves as soon as it has none left.

PBCH entries take the same path. The walk gives a PBCH entry one request at size
position 0 with A = 32 (``PbchA``), so a PBCH at CCE 48 of carrier 0 is the key {0,
48, AL8, 32}, and an AL8 PDCCH entry with a 32-bit size over the same CCEs lands on
the same job. Each job keeps a two-bit kind set, which goes to ``hnd_crc`` in the
start event and selects the valid hypotheses (Hunedoara-SCL Decoder, CRC and payload).
A CRC bit's column is one-hot on the syndrome bit it finalizes, so one masked compare
per hypothesis covers the distributed checks of both kinds. The retire carries one
outcome and one lost flag for each kind, and the reorder buffer picks the pair that
matches the kind of each entry.

The scheduler's own part of a slot is bounded. We count from the cycle in which the
slot becomes the oldest slot without a slot end, which is the cycle after the previous
slot end, or the cycle after the turn that queues it when no slot is outstanding. Take
a slot with one entry and S selected sizes, engines that retire each job at most N
cycles after its dispatch, ``job_ready`` and ``stat_ready`` low for at most J and M
cycles in a row while their valid is high, and ``rcv_idle`` low for at most R cycles
in a row during a turn. Strobes may come in any cycle. Then the slot end is handed
over within SlotBound = 19 + R + S + J + N + 2M cycles:

* the turn ends with its swap and the walk starts within 3 + R cycles,
* the last request leaves the walk 4 + S cycles later, and the job table and link
  stages take 3 more,
* the bucket pass, the select stage and the output register take 3 more, and the
  job is dispatched within 2 + J,
* the job is retired within N,
* the retire register and the pending bits take 2 cycles, and the record and the
  slot end take 2 + 2M.

For S = 1, N = 2 and R = J = M = 1 this gives 26 cycles. The scheduler proof (``make
formal``) shows this bound unbounded in time, with the tables cut to 2 entries and 2
jobs. It holds with the screen on as well. The turn's wait for the last energy write
counts toward R, and the bucket pass waits for the last verdict in a cycle that the
first term leaves spare. The bound for tables of many entries is derived in Formal
proofs (Bound for larger tables).

Internal handshakes
-------------------

All handshakes are valid/ready, and the payload is stable while valid is high and
ready is low, unless stated otherwise. Each carries its concurrent assertions.

===============================  ====================================  ============================================
From, to                         Signals                               Use
===============================  ====================================  ============================================
sched to code                    ``job_valid``, ``job_ready``,         One dispatched job, with its slot, lowest
                                 ``job`` (``job_t``)                   entry, key, K, E and the carrier's RNTIs as
                                                                       latched at walk start.
code to ratercv                  ``cjob_valid``, ``cjob_ready``,       The job with n, the mode and the info mask.
                                 ``cjob`` (``code_job_t``)
ratercv to ingest                ``store_rd_en``, ``store_rd_addr``,   Reads of the decode half, data one cycle
                                 ``store_rd_data``                     after the address, no ready.
ingest to sched                  ``dec_valid``                         The valid map of the decode half, for the
                                                                       missing-CCE check.
sched and ingest                 ``energy_row``, ``energy``,           Two row indices out, the two rows of 16 CCE
                                 ``energy_pending``                    energies of the decode half back one cycle
                                                                       later, and a flag that an energy write has
                                                                       not landed.
engine to ratercv                ``free_bufs``, ``load_buf``           The number of free channel buffers and the
                                                                       one to load next.
ratercv to engine                ``chbuf_wr_valid``, ``chbuf_wr``,     Channel-buffer writes, 16 LLRs a cycle, with
                                 then ``load_done`` with ``load_buf``  no ready because they go only to a free
                                 and ``load_job``                      buffer. ``load_done`` hands the buffer and
                                                                       the job over.
engine to result                 ``res_valid``, ``res_ready``,         Match beats and one done beat per job,
                                 ``res`` (``eng_res_t``)               contiguous per engine. The scheduler also
                                                                       sees ``res_valid`` and ``res_job``, for the
                                                                       cut point.
result to sched                  ``retire_valid``, ``retire``          One retire per decoded job with its outcome
                                 (``retire_t``)                        and lost-descriptor flag. No ready, the
                                                                       scheduler always takes it. ``screened`` is
                                                                       always 0 here.
sched to result                  ``stat_valid``, ``stat_ready``,       Status records in table order, then the slot
                                 ``stat`` (``stat_req_t``)             end.
sched to ingest and csr          ``turn_start``, ``swap``              ``turn_start`` is combinational in the
                                                                       strobe cycle, seals the ingest half and
                                                                       samples the commit bit. ``swap`` swaps the
                                                                       halves.
sched to code, ratercv, engines  ``abort``                             One-cycle pulse in the cycle after the turn
                                                                       start.
ratercv to sched                 ``rcv_idle``                          No store read is in progress, so the halves
                                                                       may swap.
csr to all                       ``ctrl`` (``ctrl_t``), ``bank``       Live control fields and the active bank.
                                 (``bank_t``)
csr_mstop to sched               ``screen_thresh``, ``mstop_bounds``   The 20 screen thresholds and the class
                                                                       boundaries, static.
===============================  ====================================  ============================================

The scheduler raises ``turn_start`` in the strobe cycle T, pulses ``abort`` in T+1 at
every turn, and pulses ``swap`` once ``rcv_idle`` is high, ``energy_pending`` is low
and at least two cycles have passed since T+1 (Hunedoara-SCL Interface, Slot turn). In
the abort cycle ``hnd_code`` and ``hnd_ratercv`` take no new job, and no channel-buffer
write or ``load_done`` leaves ``hnd_ratercv``. A job offer to ``hnd_code`` that is
still waiting is withdrawn in T+1 without ``job_ready``, which is the one place where
a valid falls before its handshake. ``rcv_idle`` is high from the cycle after the
abort, so without a pending energy write the swap comes at T+3.

The abort cuts at the engine-to-result handshake (Hunedoara-SCL Interface, Abort cut
point), because a result that has been offered may already have descriptors on the
bus. Everything upstream of it is dropped without a trace, and the scheduler retires
those jobs itself through its one retire path.

The ports of ``hnd_top`` are watched by ``hnd_port_checks``, which the top
instantiates outside synthesis, so its assertions run in every top-level testbench.
It checks the AXI4-Stream, APB4 and AXI4 rules and the reset behaviour of the
interface specification, down to the PSLVERR of every offset and the burst length
behind each WLAST. Its checks named ``a_env_`` are on the environment (the stream
source, the APB master and the AXI4 slave), so a failure there points at the
testbench.

CCE-energy pre-screening
------------------------

Most candidates of a slot are empty. Nothing was sent on their CCEs, and their soft
bits are noise at the scale that the demodulator's gain control sets. The pre-screen
finds them from the soft-bit energy before any decode, so an empty candidate never
takes an engine, a rate recovery or a code descriptor. Early termination still
handles candidates that carry energy but no codeword for us, such as another
handset's PDCCH, and the early-termination figure is measured with the screen off.

Energy of a CCE
~~~~~~~~~~~~~~~

``hnd_ingest`` adds up min(\|llr\|, 31) over the 108 soft bits of a CCE as its beats
arrive, so -32 counts as 31 and lanes 12 to 15 of beat 6 are ignored. The energy is
at most 108 x 31 = 3,348 and takes 12 bits (``EnergyW``). Its write lands a few
cycles after TLAST and carries the half of its CCE with it. ``energy_pending`` stays
high until the write has landed, and the turn holds the swap meanwhile, so the last
CCE of a slot never has its energy written into a half that already belongs to the
decode side.

A CCE whose valid bit is clear has an energy that nobody reads, because a job with a
missing CCE is never created. Each half holds 256 x 12 bits of flops, organized as 16
rows of 16 CCEs (``EnergyRows``, ``EnergyRowCces``), and the decode side reads two
whole rows a cycle through ``energy_row`` and ``energy``. The ingest registers the
rows, so a row arrives one cycle after its address and comes from the decode half as
it was in the address cycle. The screen uses only rows read during a walk with no turn
in progress, and a strobe empties the screen before the next swap can come, so no read
that it uses spans a swap.

Screen pipeline
~~~~~~~~~~~~~~~

The scheduler screens each job that a request allocates, in a pipeline behind the
job table that takes one job a cycle, so it keeps up with the walk however fast jobs
are created. A request that merges into an existing job adds nothing to screen. The
job's CCEs sit at store addresses ``store_cce`` to ``store_cce`` + AL - 1, which lie
in at most two adjacent rows. The scheduler addresses both rows from every walk
request, a cycle before the job table decides whether the request allocates a job, so
the rows are there when the new job enters the screen.

1. The first stage aligns both rows to the first CCE and masks every CCE outside the
   set.
2. The second stage reduces the (at most 16) energies with a carry-save tree into
   two partial sums.
3. The third stage adds the two partial sums to -T x AL. The sign of the result is
   the verdict.

A job is screened when its energy S is below T x AL. AL is a power of two, so T x AL
is a shift, and S fits ``JobEnergyW`` (16 bits). The verdict is one bit per job in
the job table. For example, an AL4 job with T = 100 is screened when its four CCEs
add up to 399 or less.

T is the screen threshold of the job's aggregation level and payload-size class,
entry ``mstop_index(al, class)`` = 4 x level + class of ``screen_thresh``. The class
is the number of class boundaries at or below K (``mstop_class``), the same class
that picks the job's stop table, with K = A + 24 and A = 32 for PBCH. The 20
thresholds are 12 bits each, in units of energy per CCE, and sit in
``hnd_csr_mstop`` beside the stop tables and gate thresholds, with the same write
rule. Their reset values and the study that chose them are given in Hunedoara-SCL
Decoder, CCE-energy pre-screen.

CTRL.SCREEN_ENABLE turns the screen on. The scheduler samples it at the turn, so it
holds for the whole slot. Most top-level cases write CTRL = 3 (ENABLE and
ET_ENABLE), which leaves the screen off.

Screened jobs
~~~~~~~~~~~~~

A screened job is never put in a bucket. It retires during the bucket pass, with
``retire.screened`` set, through the scheduler's one retire port. The bucket pass
waits for the verdict of the last job before it starts, and nothing of the slot has
been dispatched yet, so the retire port sees only the screen and, after a strobe, the
drops. The screen pipeline is part of the walk's idle condition, so the pass starts
in the first cycle with STATUS.WALKING low. It takes two jobs a cycle in creation
order, and a screened job enters the retire register in the cycle after its step. A
strobe discards the verdicts in flight, no screened job enters the retire register
from the strobe cycle on, and drop mode then drops every job not yet retired. How
screened jobs count in an entry's outcome, its record bits and the counters is given
in Hunedoara-SCL Interface (CCE-energy pre-screen, Entry outcome). The screen has no
build option and leaves the BUILD register unchanged.

The slot budget and the per-decode budget are unchanged, because the screen only
removes work. The 320-cycle budget from the strobe to the first job offer also holds
with the screen on. The only cycles that the screen adds to it are the wait of the
bucket pass for the last verdict, which comes three stages after its job was
allocated.

Decoding engine
---------------

An engine is built from the modules below. The sorter, the pointer tables and the CRC
unit are units of their own in the table above, and the rest sit only inside
``hnd_scl``.

===================  ======================================================================
Module               Job
===================  ======================================================================
``hnd_scl_chbuf``    Two channel buffers, and the LLR magnitude sum of each load for the
                     metric stop.
``hnd_scl_nodeseq``  Fast build only. Cuts the code into fast nodes and single bits from
                     the info mask, two cycles a node, ahead of the walk.
``hnd_scl_ctrl``     Tree walk, list passes, CRC events and the end of a job. Its
                     ``hnd_scl_walk`` keeps the position, operand addresses, drain cycles
                     and PE lending or sharing.
``hnd_scl_evtq``     Two-entry CRC event queue, and the background bits of the last Rate-1
                     or SPC node.
``hnd_scl_llrmem``   LLR blocks per stage and path slot, read through the pointer tables
                     and registered in front of the PEs. Its two ``hnd_scl_llrslice`` hold
                     four bits of every LLR each.
``hnd_scl_pe``       The 64 f/g PEs, 8 per path slot.
``hnd_scl_node``     Fast build only. Node set-up, capture banks, the ranking steps and the
                     costs offered to the list, in ``hnd_scl_nodecap`` (capture and penalty
                     sums, one per slot, 32 lanes for slots 0 and 1), ``hnd_scl_rank`` (one
                     per slot), ``hnd_scl_fork`` (order, fork count and costs) and
                     ``hnd_scl_beta`` (decisions, parity and the decided node).
``hnd_scl_list``     Path metrics, the sorter, slot placement, normalization and the
                     metric-stop compare.
``hnd_scl_mstop``    Metric-stop threshold of the node being decided, from the job's copy
                     of its (level, class) table, and the job's gate entry.
``hnd_scl_gate``     Adaptive-list build only. At the end of a first pass, whether a match
                     reaches MARGIN_THRESH and whether the job escalates.
``hnd_scl_psum``     Partial sums of every stage per path slot, read 8 or 32 lanes a path.
``hnd_scl_result``   Result beats of a finished job, matches in RNTI index order and then
                     the done beat.
``hnd_crc`` parts    ``hnd_crc_fetch`` (eight-entry event queue and fetch stage),
                     ``hnd_crc_pos`` (interleaver walk, up to eight positions a cycle),
                     ``hnd_crc_apply`` (syndromes, masks and failed marks),
                     ``hnd_crc_payload`` (payloads in natural bit order) and
                     ``hnd_crc_final`` (final check of nine hypotheses on eight paths).
===================  ======================================================================

The walk reaches the node at position i with one g at the stage above the trailing
zeros of i and then f stages down to the node. Each stage takes one PE word a cycle,
which is 8 LLR pairs per path. The operands are read through the pointer tables and
registered in front of the PEs, so a stage that reads what the previous stage has just
written needs one drain cycle. Two cases skip it. A stage of one word feeds the next f
straight from the PE outputs, and a stage of four or more words is read only where the
writes are at least a cycle old. ``hnd_scl_walk`` makes this choice at the last word of
every stage.

In the fast build, while only one path is live (before the first fork), that path
borrows the PEs of the seven idle slots and computes 64 LLR pairs a cycle on stages of
at least 64 LLRs a half. A pass with a list of 2 shares the PEs after its first fork,
when its list is ``ListShort`` and exactly slots 0 and 1 are active. The path in slot 0
then runs on the PEs of slots 0 to 3 and the path in slot 1 on those of slots 4 to 7,
so each computes 32 LLR pairs a cycle on every f and g, and PE group k of a path
computes word 4w + k of its stage, where w counts words of 32 LLRs. For example, an f
into a Rate-0 node of 128 LLRs takes 16 cycles with one slot's PEs, 2 when lent and 4
when shared. Everything that feeds the PEs follows that width. The LLR memory reads
four words of block 0 or 1, the root four channel words and the partial sums 32
lanes, and the capture of slots 0 and 1 adds 32 lanes a cycle into the penalty sums.
A stage of two shared words would need a drain cycle, so the next f takes its a half
from the memory and its b half straight from the PEs.

Every decision runs one pass of the list. The candidate metrics go into the three
sorter stages, and in the fourth cycle the survivors are placed into slots and
normalized, so a leaf or REP fork takes 4 cycles. The placement also goes out
registered once more, for the partial sums, the pointer tables and the CRC event.
Inside a Rate-1 or SPC node the child metrics of every candidate for the next fork are
prepared a cycle ahead, so the next fork is launched in the placement cycle itself and
those forks take 3 cycles each. A frozen leaf or a Rate-0 node offers only the bit-0
candidates, and the walk goes on without waiting for its pass. The fast build takes the
placement that ends a node in the list's own cycle rather than from the register, which
puts the placement and the partial-sum update in one cycle and saves a cycle on every
such node. The N = 512 budget needs that cycle, and the path is timed only in the
engine build at N_MAX = 128 (Engine timing).

At a job start the engine asks ``hnd_csr_mstop`` for the job's table over the shared
read port. A request is granted in its own cycle unless the other engine asks in the
same cycle (engine 0 goes first). The file then finds the class from the boundaries
and offers the job's sixteen stop entries and its gate entry to that engine alone,
one or two cycles after the start, and the engine keeps this copy until its next
start. The metric-stop threshold of a node is ready two cycles after the walk reaches
it, and the room left under it is registered ahead of the placement, so the stop is a
single compare against the best survivor.

The engine sends ``hnd_crc`` one ordered stream of events (``crc_evt_t``) made of a
start, node bits, fork survivor maps and an end. They are applied strictly in order,
so the CRC state is exact however far ``hnd_crc`` lags, and the engine waits for it
only at the end of a decode or when its queue is full. ``hnd_scl_evtq`` holds two
events and sends the information bits of the last Rate-1 or SPC node in the
background, eight to an event, whenever the controller has nothing to send. Behind it
``hnd_crc`` keeps its own eight-entry queue and applies one event a cycle. The fetch
stage registers the head event with its positions, and the apply stage updates every
slot from that register in the next cycle. After the end event the final check takes
three stages, and the result stage offers its beats back to back. Once loaded, the
result stage ignores the abort, which is what makes the engine-to-result handshake the
cut point.

With the full list the queue of ``hnd_crc`` does not fill in a decode, whatever the
job. ``hnd_crc`` applies the event at its head in the cycle it arrives, unless the
apply stage holds after the end event or the head waits for its bit positions. The
controller sends at most one event a cycle, its forks are at least three cycles apart,
and a Rate-1 or SPC node sends at most four bits events after its last fork. A head
waits long only where the groups ahead of the walk hold few of the K positions (at K =
41, groups 9 to 11 hold none). ``python3 -m dv.model.crc_queue`` steps the queue and
the walk cycle by cycle against a controller held only to these limits, and searches
every sequence of nodes for every K from 25 to 164 in about 30 seconds, which covers
the plain build and every code of the decoder specification. The queue then holds at
most 2 events for K from 25 to 30, 4 from 31 to 40, 5 from 41 to 56, 4 from 57 to 83
and 3 from 84 to 164. In a pass with a list of 2 a Rate-1 or SPC node sends its bits
after a single fork, and there the same search fills the queue at some K
(Hunedoara-SCL Decoder, Cycle budget at N = 512). So ``evt_ready`` falls in a
full-list pass only while the apply stage is held, and the stall of ``hnd_scl_evtq``
stays for that case.

Passes of a job
~~~~~~~~~~~~~~~

With the adaptive list built in (``AdaptiveList``, fast build only), a job can take
two passes on the same channel buffer (Hunedoara-SCL Decoder, Adaptive list). The
controller latches ET_ENABLE, AL_ENABLE and MARGIN_THRESH in the cycle it takes the
job and uses only these copies until the job retires.

The list size of the pass is ``list_q`` of ``hnd_scl_ctrl`` (``ListShort`` or
``ListFull``), and it goes out as ``list_o`` for the walk and the PE sharing. In a
short pass only slots 0 and 1 are ever live. The sorter and the placement are the same,
because the sorter's strict order already puts the best two first and a slot whose both
candidates survive always finds slot 0 or 1 free. ``hnd_scl_fork`` takes the fork
count of Rate-1 and SPC nodes from the pass's list size, and ``hnd_crc`` follows the
active mask of every event and needs nothing new.

When the first pass ends, at its final check or at a stop, the controller waits in
``StGate``. ``hnd_scl_gate`` registers the accept (some match with a margin at or
above the latched MARGIN_THRESH), the normalization sum, and the gate entry times the
mean channel magnitude. A cycle later it applies the escalation rule (Hunedoara-SCL
Decoder, Escalation gate). Every placement subtracts the best survivor's metric, so the
best live path always has metric 0 and U is the normalization sum itself. The gate
therefore reads no path metric, and ``hnd_scl`` asserts at the gate start that some
live slot has metric 0. The margin of each of the nine hypotheses is compared with
MARGIN_THRESH once, in ``hnd_scl``, on the final check that ``hnd_crc`` holds on offer,
and the gate ORs these flags, because the result stage is loaded only after the gate
has decided.

The decision is out three cycles after the pass ends. If the pass accepts a match, or
the gate does not let the job through, the first pass's result is loaded as usual.
Otherwise the controller flushes ``hnd_crc`` and the event queue, and in
``StRestart`` one cycle later starts the second pass from the root with a clean list,
normalization sum and CRC state. Only a new job requests the table and latches its
settings, so the copy made at the job start serves both passes. The load of the next
job into the other channel buffer goes on meanwhile, and an abort or a reset in either
pass drops the job.

Only the last pass produces beats. Besides the fields of a single pass they carry
``accept`` (``hnd_result`` writes a match beat only when it is set), ``list``,
``al_enabled``, ``escalated`` and ``cycles``, which counts from the cycle after the job
was taken to the result load of the last pass.

A short pass with early termination must end exactly where the model ends it, since
the gate reads the list at that point. In a full pass the controller sees the marks of
``hnd_crc`` a few cycles late, and the list may have taken more normalizations by then,
which would change U. So in a short pass with early termination each list pass is
launched only once the event queue and ``hnd_crc`` are empty, and the walk to the next
node mostly covers the wait. Because a deferred Rate-0 pass can then come long after
the walk has left its node, every capture bank of ``hnd_scl_node`` records whether its
node was captured with borrowed PEs.

The ``al_cycles`` run of ``unit/engine_fast`` measures each pass at N = 512, on
noise-only jobs of every DCI K from 36 to 164 at the three levels, with early
termination off and every job escalating (``make test``). The first pass includes the
gate and the restart. The L = 2 pass meets its limit only because its two paths share
the PEs. With each path on the eight PEs of its own slot the same run measured 561
cycles.

The ``al_cycles_et`` run repeats it with early termination on, so every list pass of
the short pass waits for ``hnd_crc`` as above. Its metric-stop tables set no limit and
every job still escalates, so each pass runs until the CRC marks stop it or to its end.
The table gives the worst pass of each run and its K.

=======  ==============  ==========================  =====
Pass     ``al_cycles``   ``al_cycles_et``            Limit
=======  ==============  ==========================  =====
L = 2    408 (K = 164)   391 (K = 153)               450
L = 8    791 (K = 164)   791 (K = 164)               800
=======  ==============  ==========================  =====

Reliability order
~~~~~~~~~~~~~~~~~

A Rate-1 or SPC node forks at most L times, so each path needs only the first eight
of its positions in (\|alpha\|, index) order. ``hnd_scl_rank`` finds them in the two
cycles after the node's last LLR word is captured. In the first cycle each group of
eight LLRs is sorted by an odd-even merge network (19 compare-exchanges in six
layers), and each pair of sorted groups is cut to its eight smallest by comparing
entry i of one group with entry 7 - i of the other. In the second cycle each of the
two bitonic halves left is sorted by a three-layer bitonic network, and the halves are
merged by counting. Entry i of one half goes to place i + c, where c is the number of
entries of the other half that come before it.

The sorting networks compare the magnitude with the position index below it, so no two
keys are equal and the tie rule needs no logic of its own. A lane outside a node of
fewer than 32 lanes keys as magnitude 127. For example, a 4-lane SPC node with
magnitudes 5, 2, 2 and 9 gets the order 1, 2, 0, 3, and places 4 to 7 hold lanes 4 to
7. The order is then loaded into ``hnd_scl_fork`` and the hard decisions into
``hnd_scl_beta``, and the two follow the slots through every placement together. We
keep them apart only so that each can be laid out alone.

Memories
--------

Every memory but the CCE store is built of flops. The ROMs are case tables generated
from the standard's tables, and their generator is committed with them.

=================================  ========================================================
Memory                             Size
=================================  ========================================================
CCE store                          2 halves x 2,048 words x 96 bits (256 CCEs of 8 words,
                                   word 7 unused), three fakeram7_2048x39 macros a half
Valid maps                         2 x 256 bits in ``hnd_ingest``
CCE energies                       2 x 256 x 12 bits in ``hnd_ingest``, 16 rows of 16 CCEs
                                   a half
Configuration banks                2 x 2,027 bits (count 7, 4 carriers x 185, 64 entries x
                                   20)
Job table and entry state          64 jobs with a 21-bit key and a verdict bit, and 64
                                   entries x 4 size positions of job index and pending bit
Metric-stop file                   20 tables of 16 stop entries, a gate threshold and a
                                   screen threshold, 12 bits each, and three class
                                   boundaries, in ``hnd_csr_mstop``
Code descriptor cache              8 x 538 bits (valid, K, E, n, mode, 512-bit info mask)
Combine buffer                     16 banks x 32 x 8 bits
Channel buffers                    2 per engine x 512 x 8 bits
LLR memory                         8 paths x 511 x 8 bits per engine, in two bit slices
Partial sums, pointers, CRC state  about 6 kbit per engine
ROMs                               reliability 1,024 x 10, input interleaver 164 x 8,
                                   sub-block pattern 32 x 5, CRC24C columns
=================================  ========================================================

Each half of the store is written by one side and read by the other, never both, so
one-port macros without a write mask are enough. The word address {CCE, beat} wastes
word 7 of every CCE but needs no address arithmetic on the stream side. The LLR memory
is the largest block of flops, about 32,700 bits per engine.

No flop array is a one-read, one-write RAM that a two-port register-file macro could
take. The combine buffer is read at 16 addresses in one cycle by the deinterleaver,
the channel buffers serve two root reads and the wide read of a path that borrows
every PE, the LLR memory is read and written by all eight paths at once, and the code
descriptor cache is compared in parallel and sets scattered bits of one mask while
another entry is read.

The combine buffer holds y in rate-matched order and is read out in natural order,
so one output word of 16 LLRs gathers LLRs from up to 16 combine words. We split the
buffer into 16 banks of 32 LLRs. Lane l of combine word u is kept in bank l XOR x(u),
where x is a 32-entry table that ``scripts/gen_tables.py`` derives from the sub-block
pattern. The table is chosen so that the 16 LLRs of every output word lie in 16
different banks at every N, and an elaboration check of ``hnd_ratercv`` fails if they
do not. The combine writes one word a cycle to the same address in every bank through
a lane swap, and the deinterleaver reads one LLR from each bank at its own address
through a 16 x 16 crossbar. For example, at N = 32 output word 0 takes y[0..8], y[10],
y[12] and y[14] from combine word 0 and y[16], y[18], y[20] and y[22] from word 1 (x =
13), which land in banks 0 to 8, 10, 12, 14 and 13, 15, 9, 11.

Measured figures
----------------

A 125 us slot at 333 MHz is 41,625 cycles, and the target is 41,600. The throughput
case is 64 decodes of N = 512 with early termination off on the default build, counted
from the strobe. Its budget adds up the slot turn, walk and bucket pass (64 entries x 4
sizes at one request a cycle, and the bucket pass at one job a cycle, where the RTL
takes two), the first code miss (1,024 ROM entries at 8 a cycle, and set-up), the
first load at AL16, 32 decodes
of 800 cycles on the engine that starts one load later (25,600 cycles), and about 100
cycles for up to 64 one-beat records after the last retire. The step budgets are those
of the table below. They are set for the default build, and the one-engine build has
no slot budget of its own.

Rate recovery takes 7 x AL + N/16 + 30 cycles for a job: seven store reads per CCE,
N/16 channel-buffer writes and about 30 cycles of pipeline and set-up. Two engines at
800 cycles a decode need one load every 400 cycles. Code construction of the next job
overlaps the current load, so even a code miss on every job next to the longest load
keeps well inside that, and with two channel buffers an engine never waits for input
after its first load.

The unit, engine and top-level testbenches measure the figures below in ``make test``,
over every seed in their run lists. A ``cycles`` run fails if a decode exceeds its
budget, and a ``throughput`` case if its slot or one of its decodes does. Either
verdict comes after every other check of the run. The plain build misses both, so its
two runs are listed as known failures (Hunedoara-SCL Verification, Known failures).

=============================  ===========  ==============  ========================================
Run                            Budget       Measured        Figure
=============================  ===========  ==============  ========================================
``unit/sched``                 320          303 to 306      Strobe to the first job offer, 64
                                                            entries of 4 sizes (256 requests),
                                                            scheduler idle at the strobe, with
                                                            the pre-screen on in some slots.
``unit/code``                  140          45 to 138       Code descriptor miss, job taken to
                                                            descriptor offered, one job at a time
                                                            with the output free, 2,618 (K, E)
                                                            cases.
``unit/ratercv``               45, 60, 90,  25, 41, 70,     Rate recovery, job taken to
                               118, 174     98, 154         ``load_done``, longest of the random
                                                            jobs that were not held up, for AL1
                                                            (N = 128), AL2 (N = 256) and AL4, AL8,
                                                            AL16 (N = 512).
``unit/engine_fast:cycles``    800          326 to 790      One decode, N = 512, DCI K from 36 to
                                                            164, early termination off, default
                                                            build.
``unit/engine_fast``           none         168 to 357      The same at N = 128 and at N = 256.
                                            and 244 to 566
``unit/engine:cycles``         800          2,729 to 3,184  One decode, N = 512, plain build.
``top:throughput``             41,600       18,074          64 decodes of N = 512, strobe to the
                                                            last status record, default build.
``top/no_et:throughput``       41,600       18,074          The same, no-early-termination build.
``top/one_engine:throughput``  none         35,755          The same, one-engine build.
``top/plain:throughput``       41,600       94,402          The same, plain build.
``top:al_throughput``          41,600       38,612          64 noise-only decodes of N = 512 with
                                                            the adaptive list enabled, every job
                                                            escalating, early termination off,
                                                            default build.
=============================  ===========  ==============  ========================================

The rate-recovery figures fit 7 x AL + N/16 + 10 cycles (one more at AL2), so the
budget leaves about 20 cycles to spare. A code cache hit is checked to take at most 4
cycles, and its exact figure is not logged. The ``unit/sched`` figure comes from the
RTL of commit c02b6cc, and every other figure in this section was measured before the
CCE-energy pre-screen was added to the RTL. The rate-recovery and
code-descriptor benches give the same figures on the release 1.2 RTL of commit 33e74ab
as on release 1.0. The accuracy, false-alarm and early-termination figures of ``make
figures`` are given with their method in Hunedoara-SCL Decoder, Measured figures.

Build options
-------------

=================  =======  ==============================================================
Option             Default  Effect
=================  =======  ==============================================================
``NumEngines``     2        Number of ``hnd_scl`` instances, 1 or 2.
``FastNodes``      1        Rate-0, Rate-1, REP and SPC nodes. Without them every node
                            splits.
``EarlyTerm``      1        Distributed-CRC checks and the metric stop. Without them only
                            the final check runs.
``AdaptiveList``   1        The first pass with a list of 2, the escalation gate and the
                            second pass (Passes of a job). Off whenever ``FastNodes`` is 0.
``NMax``           512      Sizes every engine memory. A package constant, changed only
                            for layout.
=================  =======  ==============================================================

The first four are parameters of ``hnd_top``. Each option leaves its logic out
entirely, and the BUILD register reports all five. The pre-screen is in every build.
The shipped builds are the default and the four builds that each leave out one option
(one engine, no fast nodes, no early termination, no adaptive list), and every one of
them is linted, elaborated and tested. Forks and metrics are the same with early
termination on and off, so the same vectors give the same descriptors in both, except
for decodes that the metric stop ends.

Layout plan
-----------

The full default build is far past the 40,000 cells that the layout flow takes as one
block (Full default build). So ``make synth`` synthesizes and times the full default
build, and ``make pnr`` lays out the units one by one, each alone with its ports as the
block boundary. ``hnd_csr``, ``hnd_csr_mstop``, ``hnd_result``, ``hnd_ratercv``,
``hnd_code`` and the two parts of ``hnd_ingest`` are laid out at full size. Three
builds are laid out at a reduced size, set by a define that only their layout build
passes and that overrides one package constant and nothing else: ``hnd_sched`` at 16
entries and 16 jobs (``HND_TABLE_DEPTH`` and ``HND_NUM_JOBS``, 64 and 64 shipped), the
engine units at N_MAX = 128 and ``hnd_scl_llrslice`` at N_MAX = 64 (``HND_NMAX``, 512
shipped). These are layout vehicles and not shipped builds, because the reduced engine
decodes only codes up to N_MAX and the reduced scheduler takes only 16 entries a slot.

The scheduler comes to 75,795 cells at full size (``make pnr``, at the floorplan),
because its reorder buffer and job table grow linearly with their depths. At 16 and 16
it synthesizes to 31,621 cells with the pre-screen (``make pnr-synth-sched``), with every
structure still there and the in-flight limit of 16 unchanged. The screen stays in this
build, because it takes its row address from the walk and feeds the job table's verdict
flops without a register in between, so both paths would be cut at a build boundary.

The engine does not fit the flow even at N_MAX = 128 (Engine timing), because its node
datapath is sized by the 32-leaf limit and not by N_MAX. So ``make pnr`` lays out the
engine's modules one by one at N_MAX = 128, as the builds named under Layout runs.
``ctrl`` takes ``hnd_scl_walk`` and ``hnd_scl_evtq`` with it and ``list`` takes
``hnd_pmsort``, ``hnd_crc`` is laid out in five parts (``crcpos``, ``crcfetch``,
``crcapply``, ``crcpayload`` and ``crcfinal``), and ``rank`` and ``nodecap`` are one
instance each of eight. Left out are the wrapper gates of ``hnd_crc``, the set-up and
capture banks of ``hnd_scl_node`` (2,004 cells) and the wiring of ``hnd_scl`` and
``hnd_scl_llrmem``. The engine build itself (``PNR_BUILDS=engine``) stays defined but
out of the default list.

Five modules were split so that each part fits one build. Every register, reset and
access rule is unchanged by the splits (Hunedoara-SCL Verification, Checks outside the
make targets), and the cell counts are from the synthesis step (``make
pnr-synth-<build>``).

* The node datapath was 171,542 cells in one piece at N_MAX = 128, 71,646 of them
  outside its eight ranks, so the rest sits in ``nodecap``, ``beta`` and ``fork``.
* The apply stage of ``hnd_crc`` came to 40,127 cells, so its payload rows sit in
  ``hnd_crc_payload`` (``crcapply`` 13,164 and ``crcpayload`` 28,793 cells).
* ``hnd_csr`` came to 52,842 cells with the stop tables inside it, so the file sits in
  ``hnd_csr_mstop`` (``csr`` 23,149 and ``csrmstop`` 29,755 cells). The file's answer
  is registered on its side, so the read mux over its flops is timed inside
  ``csrmstop``.
* The LLR memory with the PE sharing came to 45,762 cells at N_MAX = 64, so it is
  split by bits into two ``hnd_scl_llrslice`` instances (22,621 cells and 2,528 flops
  each). It only moves LLRs and never computes with them, so each bit position can sit
  in its own copy under the same controls. That halves the ports along with the cells
  (1,685 for a slice, 3,317 for the whole memory), where a cut between storage and read
  logic would run all 4,032 stored bits across it.
* The soft-bit store came to 50,400 cells with the pre-screen, most of them in its
  2 x 256 x 12 energy flops and their row reads. So ``hnd_ingest`` is a wrapper around
  ``hnd_ingest_store`` (framing, valid maps, energy sums and the six macros, ``ingest``
  3,638 cells) and two 6-bit slices of ``hnd_ingest_energy`` (``energyslice`` 23,270
  cells each). The energy sum is written from the store's adder and the rows are
  addressed by the scheduler, so in ``energyslice`` those paths are timed only against
  the port budget, as in ``llrslice``. The split netlist was proved equivalent to the
  unsplit one with a one-off Yosys induction check (8,663 points, the macros as cut
  points), which is not part of the repository.

Every layout uses the one flow configuration (``syn/config.mk``) and the one SDC
(``syn/hnd_top.sdc``) at 333 MHz, with the slow corner (WC) and the fast corner (BC)
timed together. A build passes when every net is routed, the router reports no DRC
violation, neither corner has negative setup, hold, recovery or removal slack, and
every reset pin of a flop has a recovery and a removal check.
``scripts/pnr_report.py`` prints these figures with the cell count, area, utilization
and run time, and fails on a missing report, a line it cannot read or a line that
repeats. Each build starts from an empty folder under ``build/pnr``. Two builds set
flow options of their own in ``syn/pnr.mk``, each with its reason there: ``crcfinal``
places its 3,168 pins one track apart, and ``ingest`` repairs hold to 60 ps on the
write data of its macros.

The SDC gives 50 ps of clock uncertainty on setup and 20 ps on hold, with its reason
in the SDC. With 20 ps on hold the ``psum`` run needs no hold buffer after clock tree
synthesis and ``ratercv`` 667, where earlier runs at 50 ps took 1,069 and about 12,000.

Hold at the unit ports needs the most care. The SDC gives every input a 20 ps minimum
delay, which is right against an ideal clock, but once the tree is built our capture
flops sit a whole insertion delay behind the clock port. So after clock tree
synthesis, just before its hold repair, the layout raises the minimum input delay to
the smallest flop clock-to-Q at the fast corner, counted from the clock pin of the
unit's earliest flop (``set_input_delay -reference_pin``, in ``syn/pnr_cts.tcl``), and
writes its values to ``4_input_hold.rpt``. A neighbour on the same tree launches no
earlier than that, and the maximum input delays also count from that pin, which is
stricter. Note that this holds at the top only while no
neighbour's flop sees a shorter insertion delay than the unit's own smallest. An
earlier form of the hook added the earliest insertion delay plus clock-to-Q at the
fast corner to every input. On the clock tree of ``sclresult`` that form left 1,742
end points below zero hold slack at WC, where the reference pin leaves 106.

The reset needs the same care. In ``hnd_top`` the raw ``rst_ni`` only reaches the
two-flop synchronizer, so it has a false path there. In every layout build, though,
``rst_ni`` is that synchronizer's output, a flop on the same clock that drives the
reset pin of every resettable flop of the unit. So the SDC gives it the input delays
of a data input, the hook above gives it the same minimum delay after clock tree
synthesis, and its recovery and removal checks are timed at both corners from
placement on. The final report (``6_corners.rpt``) gives the
worst recovery and removal slack of each corner and counts the asynchronous pins
that no tie cell holds and that have no recovery or removal slack, and a build with
such a pin fails. The resizer takes these checks as it takes the others, so the hold
repair after clock tree synthesis and after global routing also repairs removal, and
the setup repair recovery. In ``fork``, for example, clock tree synthesis found its
three reset pins below the 20 ps margin and put two hold buffers on the reset net.

A port shares no clock path with its capture flop, so unit inputs still take hold
buffers at BC. Hold is repaired to a 20 ps margin, because the last repair runs after
global routing and the routed clock nets still add a few picoseconds of skew
(``hnd_csr`` without the margin ended at -3.1 ps at BC). ``ingest`` repairs to 60 ps,
because the write data into its macros lost at least 37.5 ps of hold slack in
detailed routing.

Layout runs
~~~~~~~~~~~

Every one of the 27 builds of ``make pnr`` has a layout that passes every check of
the present flow. The table gives the latest run of each build, with the cells after
layout, the worst slack of each corner and the peak memory of the run, which is that
of detailed routing. The runs were made on commits 4826901, 8287cb9 and b3d980b, which
differ only in comments of the flow and in the report script, and the present
``scripts/pnr_report.py`` passes every one of them. Seven builds have no resettable
flop in their synthesized netlists (``energyslice``, ``nodecap``, ``pe``, ``beta``,
``llrslice``, ``crcpayload`` and ``psum``), so their reports have no reset pin and no
recovery or removal check. The engine units are at N_MAX = 128 and ``llrslice`` at 64.
Each run had three or four cores and shared the machine with one or two other runs,
so the run times are a guide only.

===============  =======  ======  =====  ==================  ================  ===================  ========  =======
Build            Run      Cells   Util.  Setup WC, BC (ps)   Hold WC, BC (ps)  Removal WC, BC (ps)  Run time  Memory
===============  =======  ======  =====  ==================  ================  ===================  ========  =======
``csr``          4826901  31,154  46.6%  +1,068.3, +1,410.1  +46.4, +19.2      +56.2, +31.7         34.2 min  9.1 GB
``csrmstop``     b3d980b  34,205  43.2%  +697.6, +1,503.7    +66.9, +20.2      +73.0, +43.4         26.0 min  10.9 GB
``result``       4826901  9,919   43.7%  +1,142.2, +1,477.6  +51.5, +18.3      +51.7, +27.7         13.3 min  3.8 GB
``ratercv``      b3d980b  35,281  41.8%  +1,115.2, +1,474.1  +51.0, +18.3      +51.0, +29.2         41.1 min  12.5 GB
``code``         b3d980b  31,527  41.9%  +853.3, +1,544.6    +53.2, +23.3      +61.9, +37.5         20.8 min  10.4 GB
``ingest``       8287cb9  11,406  40.8%  +1,044.4, +1,707.4  +84.3, +39.1      +294.4, +134.7       11.5 min  12.3 GB
``energyslice``  4826901  23,275  40.6%  +1,147.6, +1,706.4  +84.3, +31.6      no reset pin         33.8 min  7.8 GB
``sched``        4826901  35,985  43.6%  +1,211.4, +1,474.8  +41.8, +17.5      +55.1, +36.6         46.6 min  10.7 GB
``ctrl``         4826901  8,798   48.8%  +946.0, +1,367.5    +32.5, +18.2      +36.6, +23.3         11.8 min  6.5 GB
``list``         4826901  21,814  41.9%  +576.6, +1,187.6    +55.1, +18.9      +68.9, +38.0         33.5 min  7.6 GB
``pe``           4826901  16,552  41.5%  +894.2, +1,362.6    +141.3, +76.2     no reset pin         9.9 min   2.6 GB
``llrslice``     b3d980b  24,167  42.2%  +1,144.1, +1,737.9  +71.2, +28.7      no reset pin         24.2 min  8.7 GB
``crcpos``       4826901  14,226  39.3%  +1,220.5, +1,809.0  +38.6, +22.1      +41.7, +22.8         33.5 min  5.4 GB
``crcfetch``     4826901  12,280  43.3%  +1,014.4, +1,389.6  +51.0, +29.5      +51.0, +29.5         18.1 min  4.9 GB
``crcapply``     4826901  13,882  41.2%  +980.6, +1,714.9    +61.6, +30.8      +73.2, +36.7         23.4 min  5.3 GB
``crcpayload``   b3d980b  28,026  39.6%  +1,305.8, +1,789.7  +90.4, +33.8      no reset pin         34.9 min  10.0 GB
``crcfinal``     8287cb9  18,145  42.9%  +1,336.3, +1,544.9  +38.9, +24.3      +38.9, +24.3         19.0 min  10.2 GB
``rank``         4826901  13,080  41.4%  +45.9, +1,282.2     +41.0, +24.3      +55.0, +26.0         15.0 min  4.6 GB
``nodecap``      4826901  6,465   43.9%  +1,015.0, +1,640.5  +69.8, +31.6      no reset pin         10.9 min  3.0 GB
``beta``         b3d980b  21,245  40.4%  +28.3, +923.4       +89.2, +33.8      no reset pin         20.1 min  7.3 GB
``fork``         4826901  25,895  40.9%  +591.6, +1,212.6    +42.2, +30.0      +42.2, +33.8         34.3 min  8.8 GB
``chbuf``        4826901  21,783  42.2%  +393.8, +1,075.3    +46.8, +23.6      +46.8, +23.6         32.7 min  7.4 GB
``mstop``        4826901  3,074   45.6%  +1,204.1, +1,576.0  +32.1, +20.3      +45.0, +31.0         2.8 min   2.1 GB
``pathmem``      4826901  2,887   40.4%  +1,063.0, +1,443.0  +22.5, +25.1      +22.5, +25.1         6.4 min   2.2 GB
``psum``         b3d980b  20,706  39.3%  +1,256.1, +1,837.4  +80.5, +29.7      no reset pin         18.2 min  7.2 GB
``nodeseq``      4826901  1,423   44.9%  +1,834.2, +2,112.3  +37.6, +18.5      +39.7, +28.4         2.1 min   1.6 GB
``sclresult``    4826901  12,803  51.1%  +1,355.8, +1,858.6  +35.0, +18.7      +36.2, +23.2         15.6 min  4.3 GB
===============  =======  ======  =====  ==================  ================  ===================  ========  =======

The worst setup slack is that of ``beta`` (+28.3 ps at WC), on a path from the
``place_now_src_i`` port straight through to the ``info_o`` port, then ``rank``
(+45.9 ps), on a path from the ``llr_i`` port to ``half_q``. The worst hold slack is
that of ``sched`` (+17.5 ps at BC). Recovery has at least +1,393.6 ps (``csrmstop`` at
WC), and the worst removal slack is +22.5 ps (``pathmem`` at WC).

Every engine unit that the adaptive list changed (``nodecap``, ``ctrl``, ``psum``,
``list`` with ``hnd_pmsort``, ``fork``, ``sclresult`` and ``llrslice``) passes on its
RTL.

``sclresult`` passes at the default 40% core with 794 hold buffers after clock tree
synthesis. Under 50 ps of hold uncertainty its inputs took 7,697, which needed a 25%
core.

``ratercv`` is the largest router load. Its first detailed-routing pass leaves 15,765
violations, most of them end-of-line faults on M2, which the later passes bring to 117,
8 and 0. At 12.5 GB it needs the most memory of any build.

Gate-level runs
~~~~~~~~~~~~~~~

``make gate`` runs the synthesized top with the PDK's cell models and our own model
of the fakeram macro (one port, no write mask, read data one cycle after the
address). Every run uses the netlist of the one-engine top with N_MAX = 128, which the
flow synthesizes into ``build/gate/reduced``. The reset logic does not depend on
N_MAX, and AL1 codes (N = 128) decode exactly as in the default build. At AL2 and
above this build stops the mother code at N = 128 and repeats it to fill E, so its
cases are written with ``gen_top_cases --build reduced``, whose model and transmitter
stop at N = 128 as well.

===================  ==========  ==============================================================
Target               Simulator   Check
===================  ==========  ==============================================================
``make gate-reset``  Icarus      Clock, reset and every flop start unknown. The six control
                                 outputs (``s_axis_tready_o``, ``apb_pready_o``,
                                 ``m_axi_awvalid_o``, ``m_axi_wvalid_o``, ``m_axi_bready_o``,
                                 ``irq_o``) must be 0 in reset and in the first cycle after it,
                                 then hold their idle values (TREADY and PREADY 1, the rest 0)
                                 for 64 cycles.
``make gate-regs``   Icarus      Reset values of ID, BUILD (0x771 in this build), CTRL,
                                 TABLE_COUNT, STATUS, IRQ_ENABLE, SLOT_COUNT, DESC_BASE_LO and
                                 STAT_BASE_LO, then ten registers written and read back.
                                 STAT_BASE_LO takes all ones and two alternating patterns, so
                                 every read data bit is seen at 1 and at 0. Every access must
                                 complete without wait states or PSLVERR, and the six control
                                 outputs must hold their idle values.
``make gate-top``    Verilator   The top-level testbench runs each case of ``GATE_CASES`` on
                     and Icarus  the RTL and records the inputs and outputs of ``hnd_top`` at
                                 every falling edge. The netlist replays those inputs in Icarus
                                 from unknown state, and its outputs are sampled just before
                                 each rising edge. No control output may be X, and every output
                                 must equal that of the RTL run (address and data only while
                                 valid). The testbench then runs against a player of the
                                 netlist's outputs that fails on any input that differs from
                                 the recording, so its own checks against the reference model
                                 judge the netlist.
===================  ==========  ==============================================================

The cases of ``make gate-top`` are in ``dv/tests/cases/reduced``, and all of them run
with early termination on and the reset metric-stop tables.

========================  ================================================================
Case                      Stimulus
========================  ================================================================
``top_gate.txt``          Reset values and register read-back, then one slot of two AL1
                          decodes (one DCI with A = 40 and one noise candidate).
``top_gate_levels.txt``   One slot with a DCI at each level from AL1 to AL16 (A = 24, 40,
                          60, 40 and 100), so E runs from 108 to 1,728 on the N = 128
                          mother code, and an AL16 entry of three sizes over noise.
``top_gate_pending.txt``  Two carriers with eight AL2 entries. AWREADY is held low from
                          the first strobe on, and the next strobe comes 1,200 cycles
                          later, so it finds the first slot's jobs pending and they are
                          dropped (outcome 3, OVERRUN). The second slot is then decoded in
                          full.
``top_gate_ring.txt``     A status ring of four records and a descriptor ring of two. A
                          slot of seven AL2 entries with four DCIs loses three records and
                          two descriptors at the full rings, and the next slot of three
                          entries fits once the testbench has read the rings.
========================  ================================================================

A failed case does not stop the others, and every case keeps its traces and logs in
``build/gate/cases/<case>``. One case can be run alone, for example ``make gate-top
GATE_CASES=dv/tests/cases/reduced/top_gate_ring.txt``. A target fails on a missing
netlist, cell model or case file, a simulator error, a run past ``GATE_TIMEOUT``
seconds, or a failed check. Another netlist can be given through ``GATE_NETLIST``
(reset and register benches) or ``GATE_TOP_NETLIST`` (top-level cases). For the full
default build the defines and parameters of the reduced build must be cleared and a
case of the default build named, for example::

  make gate-top GATE_TOP_NETLIST=build/synth/results/asap7/hnd/default/1_2_yosys.v \
    GATE_TOP_DEFINES= GATE_TOP_PARAMS= GATE_CASES=dv/tests/cases/top_carriers.txt

The netlist runs in Icarus and Verilator runs only the testbench, because Verilator
had not finished building the flat netlist of release 1.0 with the testbench after 66
minutes at 5.5 GB. The flow keeps the units and the engine's units as modules of their
own in this netlist (``GATE_KEEP`` in ``dv/gate/gate.mk``), so its synthesis log counts
the cells of each. Icarus 13 cannot read ``hnd_pkg``, which holds an unpacked array
parameter, so the Icarus benches take the port widths of ``hnd_top`` from
``dv/gate/tb_gate_pkg.sv``, and their build fails when a port width differs from the
netlist's.

Planted faults showed that the runs can fail. A flipped descriptor, status or input
bit, ``irq_o`` held low and a PE sign bit stuck at 0 each failed ``make gate-top`` on
the netlist of commit 445b8ec. A missing reset flop, ``irq_o`` forced to X, inverted
reset values, stuck read-data bits and a stuck write enable each failed ``make
gate-reset`` or ``make gate-regs`` on the release 1.0 netlist.

Two earlier netlists turned outputs X through X pessimism in simulation rather than a
fault of the logic, and the RTL now avoids both.

* On the release 1.2 netlist (commit 32ffa39) WVALID went X in the second cycle after
  reset and stayed X. The count of the W record FIFO of ``hnd_result``
  (``u_wrec_fifo``) was updated through a term of the form ``wlast | !wlast`` in the
  gates, and WLAST came from the ``is_desc`` bit of the FIFO head, which had no reset.
  From commit cf18f52 on, ``hnd_fifo`` can reset the top bits of its entries
  (``ResetW``), and ``u_wrec_fifo`` resets ``is_desc`` that way.
* On the netlist of commit cf18f52 the engine's outputs turned X in cycle 358 of
  ``top_gate``. Between passes the costs from the node are undefined, so the outputs
  of ``hnd_pmsort`` were X in cycles without a placement. Synthesis had folded the
  hold of ``pm_q`` into the placement data (``pm_d = active_d ? chosen - best : 0`` in
  ``hnd_scl_list``), so in cycle 339 a path metric took the X through an OA222 cell
  whose terms are 1 for any known sorter output, and the next placement spread it.
  The cone of that D input with its 73 unknown inputs set to 64 random patterns gave
  the held value each time. From commit f1ff373 on, ``hnd_scl_list`` gives the sorter
  all ones for every candidate that a pass does not load live, so the sorter's
  outputs stay known. A netlist of the present RTL without that change also passed
  ``top_gate``, so whether the X shows depends on how synthesis shapes the hold logic.

The present runs use the reduced netlist of commit 8761cf3, which has 661,955 cells
(61,142 flops, 16,187 of them with an asynchronous reset, and six macros) and
101,080 um2 of cell area. Its synthesis took 38 minutes with a peak of 2.3 GB.
Compiling the netlist in Icarus peaks at 7.2 GB, so a gate-level target needs that
much free memory for its first two minutes. ``make gate-top`` built its three
testbenches in about 2 minutes. Every run passed, and in ``top_gate`` no output of the
list or the sorter is X after reset. The register bench takes the expected ID from the
register header, and CTRL resets to 0xA (ET_ENABLE and SCREEN_ENABLE).

======================  ========  ======  ===========================================
Run                     Time      Cycles  Result
======================  ========  ======  ===========================================
``make gate-reset``     103 s             Passed.
``make gate-regs``      105 s             Passed.
``top_gate``            234 s     930     Passed, no output differs from the RTL run.
``top_gate_levels``     1,112 s   2,975   Passed, no output differs from the RTL run.
``top_gate_pending``    1,025 s   3,865   Passed, no output differs from the RTL run.
``top_gate_ring``       738 s     3,400   Passed, no output differs from the RTL run.
======================  ========  ======  ===========================================

What the gate-level runs leave out is given in Hunedoara-SCL Verification,
Gate-level runs.

Synthesis
---------

``make synth`` runs the synthesis step of the stock OpenROAD flow on the ASAP7
platform for each build in ``SYNTH_BUILDS`` (the default build unless set), one at a
time, because a full-size run needs over 10 GB. Every build uses the one flow
configuration and the one SDC. The CCE store is mapped to ``fakeram7_2048x39`` through
``hnd_ram_1p``, and the engine memories are flops. The units of the table under Full
default build keep their hierarchy so that their cells can be counted, and everything
below them is flattened.

The netlist is timed with OpenSTA at the slow corner (WC) against the SDC. Before
placement the synchronized reset is one unbuffered net to every flop, so the recovery
and removal checks are turned off and only data pins are timed.
``scripts/synth_report.py`` prints the cells and area of each unit, the flop and macro
counts, the worst and total negative slack and the ten worst end points. Flow output
goes to ``build/synth``. Note that ABC buffers a net of high fanout before placement
as a chain of ``BUFx2`` cells, each driving ten pins, and the slacks below include
these chains.

The other shipped builds were synthesized at full size in the same way (``make synth
SYNTH_BUILDS=<build>``), each one parameter apart from the default build. Each meets
3.0 ns at WC with no failing end point, and in each the worst end points are again
the half-merge registers of the reliability order. The plain build (``FastNodes`` = 0) misses the slot budget in simulation and
has not been synthesized at full size.

==============  =======  =========  =======  =========  ========  ======
Build           RTL      Cells      Flops    Worst WC   Run time  Memory
==============  =======  =========  =======  =========  ========  ======
``one_engine``  16b404f  941,404    102,631  +432.2 ps  3,353 s   5.4 GB
``no_al``       670741b  1,586,218  165,413  +461.1 ps  5,520 s   6.3 GB
``no_et``       670741b  1,615,121  165,868  +391.8 ps  7,568 s   7.3 GB
==============  =======  =========  =======  =========  ========  ======

Without the adaptive list each ``hnd_scl`` has 573,237 and 565,419 cells without its
three kept parts, against 587,232 and 586,891 in the default build of commit 31253c8,
and every other unit is within 2% of its count there. Without early termination each
``hnd_crc`` has 75,668 and 75,527 cells (79,085 and 79,200 with it). The ``no_et`` run
shared the machine with the ``no_al`` run and a ``.ci/run``, so its run time is longer
than its work.

Full default build
~~~~~~~~~~~~~~~~~~

``make synth`` of the full default build on the RTL of commit 31253c8 (the pre-screen
with the energy rows still read without a register, and the adaptive list) took 6,234 s
with a peak of 7.5 GB in Yosys. The netlist has 1,620,860 cells (166,272 flops and six
macros) and 219,463 um^2, and it meets 3.0 ns at WC with no failing end point. The worst
slack is +444.5 ps, and the ten worst end points are the half-merge registers of the
reliability order (``gen_rank[*].u_rank.half_q``, +444.5 to +455.7 ps).

=======================================================  ===================  =================
Unit (default build, WC)                                 Cells                Area (um^2)
=======================================================  ===================  =================
``hnd_scl``, each of two, without the three parts below  587,232 and 586,891  71,355 and 71,107
``hnd_crc``, each of two                                 79,085 and 79,200    9,481 and 9,490
``hnd_pmsort``, each of two                              10,147 and 10,165    1,264
``hnd_pathmem``, each of two                             3,471                387
``hnd_sched``                                            83,877               10,808
``hnd_ingest`` with its six fakeram7_2048x39 macros      49,895               26,379
``hnd_ratercv``                                          34,199               4,895
``hnd_code``                                             31,153               4,138
``hnd_csr_mstop``                                        30,053               4,037
``hnd_csr``                                              23,312               3,323
``hnd_result``                                           8,670                1,147
``hnd_top`` in all                                       1,620,860            219,463
=======================================================  ===================  =================

Scheduler and soft-bit store
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth SYNTH_BUILDS=sched`` and ``SYNTH_BUILDS=ingest`` synthesize ``hnd_sched``
(64 entries, 64 jobs) and ``hnd_ingest`` (with its six macros) alone at full size,
flattened, and time them in the same way. Their ports get the SDC's 20% of the cycle,
so the energy row read, which crosses from the scheduler to the store, is timed as a
flop-to-port path in one build and a port-to-flop path in the other. Both builds were
run on the RTL of commit 5e9fe0b, in which the store registers the energy rows. The
memory figure is the peak of the largest process of the run.

==========  ================================  ==================  ======================  ===========  ======
Build       Cells                             Worst slack at WC   Worst end point         Run time     Memory
==========  ================================  ==================  ======================  ===========  ======
``sched``   85,215 (10,320 flops)             +1,494.2 ps         ``turn_start_o``        207 s        0.6 GB
``ingest``  50,400 (7,201 flops, six macros)  +1,880.9 ps         ``energy_o`` register   74 s         0.5 GB
==========  ================================  ==================  ======================  ===========  ======

Neither build has a failing end point. A ``report_checks`` through the row ports of
the two netlists shows the row address reaching ``energy_row_o`` 659 ps after the clock
(+1,691.0 ps of slack), and the store taking 447 ps from ``energy_row_i`` to its row
register, so before placement the whole read comes to about 1.1 ns of the 2.95 ns
cycle when the two units sit side by side.

Engine timing
~~~~~~~~~~~~~

The full build flattens each engine, so its report cannot tell which of the engine's
units a path crosses. ``make synth SYNTH_BUILDS=engine`` therefore synthesizes
``hnd_scl`` alone at N_MAX = 128 (``SYNTH_ENGINE_NMAX``) with every other parameter as
shipped, keeps the hierarchy of its units, and times it the same way. The cell names
of a path then show the units it passes through (``u_list``, ``gen_fast.u_node``,
``u_ctrl``, ``u_psum`` and so on).

On the RTL of commit 30a655c the engine build meets 3.0 ns at WC with no failing end
point. Its worst slack is +386.6 ps, and all ten worst end points are fork costs
(``u_fork``, ``cost0_o`` and ``cost1_o``, up to +456.4 ps). The netlist has 429,353
cells and 29,377 flops, and the two LLR slices have 34,419 and 35,308 cells. The run
took 45 minutes with a peak of 1.7 GB. At N_MAX = 512 the partial sums and pointer
tables grow while the node and list logic stays the same, so the parent select drives
four times as many loads in the partial sums.

In a list of 2 the capture of slots 0 and 1 takes 32 lanes, and their penalty sums are
a pairwise tree, five adders deep, because a chain of 32 adders missed 3.0 ns in the
engine build. ``make synth SYNTH_BUILDS=nodecap`` times that capture alone at N_MAX =
512 (``CapLanes`` = 32), and it went from -706.2 ps and 9,983 cells with the chain to
+1,122.3 ps and 5,457 cells with the tree.

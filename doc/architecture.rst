Hunedoara-SCL Architecture
==========================

Hunedoara-SCL decodes each slot's PDCCH candidates during the following slot. The
soft bits of slot k stream into one half of a ping-pong CCE store while the other
half, with slot k-1, is read by the decode side. At the strobe that ends slot k
the halves swap, the scheduler turns the slot k table into a list of distinct
decode jobs, each job gets its code built and its rate recovered, two CRC-aided
SCL engines with list size 8 decode the jobs, and the result writer puts
descriptors and status records into rings in system memory. Everything runs on
one 333 MHz clock with one reset, so there is no clock-domain crossing.

What the block does at its ports is given in the interface specification
(Hunedoara-SCL Interface), and the decoding algorithm in the decoder
specification (Hunedoara-SCL Decoder). Here we explain how the work is split
between the units and why the budgets hold.

Block diagram
-------------

::

                  +------------+      +-----------------------+
   s_axis ------->| hnd_ingest |----->| CCE store, 2 halves   |
                  +------------+      +-----------------------+
                     ^     |                     |
        turn_start,  |     | valid map           | decode-half reads
        swap         |     v                     v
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

The scheduler sends status records down to ``hnd_result`` and gets retires back
from it, and it also sees which engine results have been offered. Its abort
pulse goes to ``hnd_code``, ``hnd_ratercv`` and the engines. ``hnd_csr`` holds
the registers and both configuration banks, drives the active bank and the
control fields to the other units and collects their events.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 16 56 28

   * - Unit
     - Job
     - Main state
   * - ``hnd_ingest``
     - Writes stream beats into the ingest half at {TUSER, beat}, keeps a valid
       bit per CCE, checks framing, seals the half at a turn start and swaps the
       halves on the swap pulse.
     - CCE store, two valid maps
   * - ``hnd_sched``
     - Runs the slot turn and the waiting-slot queue, walks and validates the
       table, merges duplicate requests, orders jobs into buckets, dispatches
       up to 16 jobs, aborts at a turn and issues status records in table
       order.
     - Job table with key compare, bucket lists, per-entry pending state,
       waiting-slot queue
   * - ``hnd_code``
     - Derives N and the rate-matching mode for (K, E), scans the reliability
       ROM into an info mask and caches code descriptors.
     - Descriptor cache
   * - ``hnd_ratercv``
     - Reads a job's CCEs, undoes repetition, puncturing or shortening,
       sub-block deinterleaves and loads a free channel buffer of an engine.
     - Combine buffer
   * - ``hnd_scl``
     - Fast-SSCL list decoder, L = 8, with 64 f/g PEs and Rate-0, Rate-1, REP
       and SPC nodes. One instance per engine.
     - Channel buffers, LLR and partial-sum memories
   * - ``hnd_pmsort``
     - Picks the best 8 of 16 candidates with the fixed tie rule in three
       pipeline stages. One per engine.
     - Pipeline registers
   * - ``hnd_pathmem``
     - Per-path pointer tables that give lazy copy of the LLR and partial-sum
       memories. One per engine.
     - Pointer tables
   * - ``hnd_crc``
     - Per-path CRC24C syndromes through the input interleaver, early
       termination checks, the final check of 8 RNTIs and the PBCH check on 8
       paths and payload extraction. One per engine.
     - Syndromes, hypothesis masks, payloads
   * - ``hnd_result``
     - Applies the margin threshold, writes descriptors and status records over
       AXI4, keeps the ring indices and retires jobs after their write
       responses.
     - Command queue, burst tracker
   * - ``hnd_csr``
     - APB4 registers, shadow and active banks with copy on commit, interrupt
       and counters.
     - Banks, counters
   * - ``hnd_csr_mstop``
     - Metric-stop class boundaries, stop tables and gate thresholds, written
       through ``hnd_csr``, and the engines' shared read port for the table
       copy at a job start.
     - Stop tables, gate thresholds

The scheduler is split into ``hnd_sched_walk`` (table walk and validation),
``hnd_sched_jobs`` (job table, buckets and dispatch) and ``hnd_sched_rob``
(status reorder buffer) under ``hnd_sched``, and ``hnd_csr`` keeps both
configuration banks in ``hnd_csr_bank``. ``hnd_csr_mstop`` sits beside
``hnd_csr`` in ``hnd_top``. ``hnd_csr`` decodes the APB side and hands each
transfer to it over a plain request (``reg_req_t``, the shape that the bank
takes as well). The file answers in the access phase from its own flops
(``reg_rsp_t``), and ``hnd_csr`` ORs that answer into its registered read data
and PSLVERR. ``hnd_result`` hands the W channel to
``hnd_result_beats``, which lays each queued record out as its descriptor or
status beats. The modules of an engine are listed under Decoding engine.
``hnd_fifo`` is the flop FIFO of ``hnd_result`` and ``hnd_crc_fetch``. The constant
tables and the reliability ROM are in ``hnd_tables.sv``, which
``scripts/gen_tables.py`` generates from py3gpp.

The one RAM, the CCE store, sits behind ``hnd_ram_1p`` and the reset
synchronizer behind ``hnd_rst_sync``. Types, widths, record layouts and register
offsets come from ``hnd_pkg``.

Job flow
--------

A slot's work goes through the units as follows. Take an entry on carrier 0 with
AL4 at first CCE 8 and sizes 40 and 60 selected. The walk issues two requests,
{0, 8, AL4, 40} and {0, 8, AL4, 60}. Each is looked up in the 64-job table by a
parallel compare. If another entry already named the same key, the request
merges into that job, otherwise it allocates a new one. After the walk one pass
over the job table puts each job into one of 20 bucket lists (4 priorities x 5
aggregation levels), and dispatch takes the head of the first non-empty bucket.
So no part of the ordering is a search.

``hnd_code`` finds N = 512 and puncturing for both jobs (E = 432), builds the
info masks or finds them in its cache, and passes each job on. ``hnd_ratercv``
reads store addresses CCE_BASE + 8 to CCE_BASE + 11, seven words each, and loads
the recovered LLRs into a free channel buffer of the engine with more free
buffers (engine 0 on a tie). The engine decodes and offers zero or more match
beats and one done beat. ``hnd_result`` writes a descriptor for every match at
or above the margin threshold and retires the job once every burst issued before
its done beat, on either ring, has its write response. A slot end waits the same
way, so one count of outstanding bursts serves both, at the cost of a retire
sometimes waiting for a burst of another job. BREADY is high while any burst
awaits its response. A response that arrives while a retire or a slot end still
holds the head of the burst tracker is counted and applied once its burst
reaches the head. The retire clears the pending
bits of every entry that names the job, and the status record of the oldest
entry leaves as soon as it has none left.

PBCH entries take the same path. The walk gives a PBCH entry one request at
size position 0 with A = 32 (``PbchA`` in ``hnd_pkg``), so a PBCH at CCE 48 of
carrier 0 is the key {0, 48, AL8, 32}. If an AL8 PDCCH entry with a 32-bit size
names the same CCEs, both requests land on one job. Each job keeps a two-bit
kind set, which goes out with the job as its ``dci`` and ``pbch`` flags and on
to ``hnd_crc`` in the start event. The code, rate recovery and decode are those
of any DCI job with A = 32 at AL8, because the PBCH code is exactly that code.

``hnd_crc`` starts every syndrome at zero and compares it with nine expected
values, which it registers at the start event: the ones term of K xor each RNTI,
and zero for the PBCH. A CRC bit's column is one-hot on the syndrome bit it
finalizes, so one masked compare per hypothesis covers the distributed checks of
both kinds, and a path is marked once its nine-bit mask is empty. The final
check compares each syndrome with all nine values, and the result stage sends
the PBCH match last with its kind set. ``hnd_result`` keeps its detected and
lost flags per engine and per kind, and the retire carries one outcome and one
lost flag for each kind. The reorder buffer picks the pair that matches the
kind of each entry, so an entry never counts a match of the other kind.

The scheduler's own part of a slot is bounded in cycles. We count from the cycle
in which the slot becomes the oldest slot without a slot end, that is, the cycle
after the previous slot end, or the cycle after the turn that queues it when no
slot is outstanding. Take a slot with one entry and S selected sizes, engines
that retire each job at most N cycles after its dispatch, ``job_ready`` and
``stat_ready`` low for at most J and M cycles in a row while their valid is high,
and ``rcv_idle`` low for at most R cycles in a row during a turn. Strobes may come
in any cycle. Then the slot end is handed over within SlotBound = 19 + R + S + J +
N + 2M cycles. The terms add up as follows:

* the turn ends with its swap and the walk starts within 3 + R cycles,
* the last request leaves the walk 4 + S cycles later, and the job table and link
  stages take 3 more,
* the bucket pass, the select stage and the output register take 3 more, and the
  job is dispatched within 2 + J,
* the job is retired within N,
* the retire register and the pending bits take 2 cycles, and the record and the
  slot end take 2 + 2M.

For S = 1, N = 2 and R = J = M = 1 this gives 26 cycles. The scheduler proof
(``make formal``) shows this bound unbounded in time, with the tables cut to 2
entries and 2 jobs.

Internal handshakes
-------------------

All handshakes are valid/ready, and the payload is stable while valid is high
and ready is low, unless stated otherwise. Each carries its concurrent
assertions.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - From, to
     - Signals
     - Use
   * - sched to code
     - ``job_valid``, ``job_ready``, ``job`` (``job_t``)
     - One dispatched job, with its slot, lowest entry, key, K, E and the
       carrier's RNTIs as latched at walk start.
   * - code to ratercv
     - ``cjob_valid``, ``cjob_ready``, ``cjob`` (``code_job_t``)
     - The job with n, the mode and the info mask.
   * - ratercv to ingest
     - ``store_rd_en``, ``store_rd_addr``, ``store_rd_data``
     - Reads of the decode half, data one cycle after the address, no ready.
   * - ingest to sched
     - ``dec_valid``
     - The valid map of the decode half, for the missing-CCE check.
   * - engine to ratercv
     - ``free_bufs``, ``load_buf``
     - The number of free channel buffers and the one to load next.
   * - ratercv to engine
     - ``chbuf_wr_valid``, ``chbuf_wr``, then ``load_done`` with ``load_buf``
       and ``load_job``
     - Channel-buffer writes, 16 LLRs a cycle, with no ready because they go
       only to a free buffer. ``load_done`` hands the buffer and the job over.
   * - engine to result
     - ``res_valid``, ``res_ready``, ``res`` (``eng_res_t``)
     - Match beats and one done beat per job, contiguous per engine. Each beat
       carries the ET_ENABLE value that the engine latched when it started the
       decode, for the descriptor.
   * - engine to sched
     - ``res_valid``, ``res_job``
     - Lets the scheduler see which jobs have been handed off, for the cut point.
   * - result to sched
     - ``retire_valid``, ``retire`` (``retire_t``)
     - One retire per job with its outcome and lost-descriptor flag. No ready,
       the scheduler always takes it.
   * - sched to result
     - ``stat_valid``, ``stat_ready``, ``stat`` (``stat_req_t``)
     - Status records in table order, then the slot end.
   * - sched to ingest and csr
     - ``turn_start``
     - Combinational in the strobe cycle. Seals the ingest half and samples the
       commit bit.
   * - sched to ingest
     - ``swap``
     - One-cycle pulse that swaps the halves.
   * - sched to code, ratercv, engines
     - ``abort``
     - One-cycle pulse in the cycle after the turn start.
   * - ratercv to sched
     - ``rcv_idle``
     - No store read is in progress, so the halves may swap.
   * - csr to all
     - ``ctrl`` (``ctrl_t``), ``bank`` (``bank_t``)
     - Live control fields and the active bank.

Inside each engine, ``hnd_scl`` sends ``hnd_crc`` one ordered stream of events
(``crc_evt_t``). A start, node bits, fork survivor maps and an end are applied
strictly in order, so the CRC state is exact however far ``hnd_crc`` lags, and
the engine waits for it only at the end of a decode or when its queue is full.
The decode controller (``hnd_scl_ctrl``) hands its events to a two-entry queue
(``hnd_scl_evtq``), which also sends the information bits of the last Rate-1 or
SPC node in the background, eight to an event, whenever the controller itself
has nothing to send.

The turn itself is a short sequence. The scheduler raises ``turn_start`` in the
strobe cycle T, pulses ``abort`` in T+1 at every turn, and pulses ``swap`` once
``rcv_idle`` is high and at least two cycles have passed since T+1. In the abort
cycle ``hnd_code`` and ``hnd_ratercv`` take no new job, and no channel-buffer
write or ``load_done`` leaves ``hnd_ratercv``. A job offer to ``hnd_code`` that
is still waiting is withdrawn in T+1 without ``job_ready``, the one place where
a valid falls before its handshake. ``rcv_idle`` is high from the cycle after
the abort, so the swap comes at T+3 and TREADY is low from T+1 to T+3, well
inside the 16 cycles that the interface allows.

We keep one cut point for the abort, the engine-to-result handshake, because a
result that has been offered may already have descriptors on the bus.
Everything upstream of it can be dropped without a trace, and the scheduler
retires those jobs itself through the one retire path.

The ports of ``hnd_top`` are watched by ``hnd_port_checks``, which the top
instantiates outside synthesis, so its assertions run in every top-level
testbench. It checks the AXI4-Stream, APB4 and AXI4 rules and the reset
behaviour that the interface specification gives, down to the PSLVERR of every
offset and the burst length behind each WLAST. Its checks named ``a_env_`` are
on the environment (the stream source, the APB master and the AXI4 slave), so a
failure there points at the testbench.

Decoding engine
---------------

An engine is built from the modules below. The sorter, the pointer tables and
the CRC unit are units of their own in the table above, and the rest sit only
inside ``hnd_scl``.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Job
   * - ``hnd_scl_chbuf``
     - Two channel buffers, and the LLR magnitude sum of each load for the
       metric stop.
   * - ``hnd_scl_nodeseq``
     - Fast build only. Cuts the code into fast nodes and single bits from the
       info mask, two cycles a node, and runs ahead of the walk.
   * - ``hnd_scl_ctrl``
     - Tree walk, list passes, CRC events and the end of a job.
   * - ``hnd_scl_walk``
     - Inside ``hnd_scl_ctrl``. Walk position, the choice between the next
       f and a drain cycle, operand read addresses and the registered PE
       write address, and whether the PEs are lent or shared.
   * - ``hnd_scl_evtq``
     - Two-entry CRC event queue, and the background bits of the last Rate-1
       or SPC node.
   * - ``hnd_scl_llrmem``
     - LLR blocks per stage and path slot, read through the pointer tables and
       registered in front of the PEs, one, four or eight words a path.
   * - ``hnd_scl_llrslice``
     - Inside ``hnd_scl_llrmem``, twice. Four bits of every LLR of the memory,
       with the whole read and write logic on the shared controls.
   * - ``hnd_scl_pe``
     - The 64 f/g PEs, 8 per path slot, which a lone path borrows and the two
       paths of a list of 2 share four slots each.
   * - ``hnd_scl_node``
     - Fast build only. Node set-up, capture banks and word count, the two
       ranking steps, and the costs offered to the list.
   * - ``hnd_scl_nodecap``
     - Inside ``hnd_scl_node``, one per path slot. The node's LLRs as the PEs
       write them, their hard decisions, and the penalty sums of Rate-0 and REP
       nodes in two banks. Slots 0 and 1 take 32 lanes a cycle from shared PEs.
   * - ``hnd_scl_rank``
     - Inside ``hnd_scl_node``, one per path slot. The eight least reliable
       positions of a Rate-1 or SPC node, in order.
   * - ``hnd_scl_fork``
     - Inside ``hnd_scl_node``. Order of every slot in a Rate-1 or SPC node,
       the fork count, and the costs of the first and the next fork.
   * - ``hnd_scl_beta``
     - Inside ``hnd_scl_node``. Decisions and parity of every slot, the forked
       bit set at each placement, and the decided node as codeword and as
       information bits.
   * - ``hnd_scl_list``
     - Path metrics, the sorter, slot placement, normalization and the
       metric-stop compare.
   * - ``hnd_scl_mstop``
     - Metric-stop threshold of the node being decided, from the table of the
       job's aggregation level. Also keeps the job's gate entry.
   * - ``hnd_scl_gate``
     - Adaptive-list build only. At the end of a first pass, whether a match
       reaches MARGIN_THRESH and whether the job escalates.
   * - ``hnd_scl_psum``
     - Partial sums of every stage per path slot, read 8 or 32 lanes a path.
   * - ``hnd_crc_fetch``
     - Inside ``hnd_crc``. The eight-entry event queue, and the fetch stage that
       registers the head event with its bit positions as one batch
       (``crc_batch_t``).
   * - ``hnd_crc_pos``
     - Inside ``hnd_crc``. The input interleaver walk, up to eight bit positions
       a cycle.
   * - ``hnd_crc_apply``
     - Inside ``hnd_crc``. Syndromes, hypothesis masks and failed marks of the
       eight path slots, and the nine expected values of the job.
   * - ``hnd_crc_payload``
     - Inside ``hnd_crc``, beside ``hnd_crc_apply``. The payload of each path
       slot in natural bit order, updated from the same batch in the same cycle.
   * - ``hnd_crc_final``
     - Inside ``hnd_crc``. The final check of all nine hypotheses on the eight
       paths.
   * - ``hnd_scl_result``
     - Result beats of a finished job, matches in RNTI index order and then the
       done beat.

The walk reaches the node at position i with one g at the stage above the
trailing zeros of i and then f stages down to the node. Each stage takes one PE
word a cycle, which is 8 LLR pairs per path. The operands are read through the
pointer tables and registered in front of the PEs, so a stage that reads what
the previous stage has just written needs one drain cycle. Two cases skip it: a
stage of one word feeds the next f straight from the PE outputs, and a stage of
four or more words is read only where the writes are at least a cycle old.
``hnd_scl_walk`` makes this choice at the last word of every stage, and the
controller only runs the drain cycle that it asks for. In
the fast build, while only one path is live (before the first fork), that path
borrows the PEs of the seven idle slots and computes 64 LLR pairs a cycle on
stages of at least 64 LLRs a half.

A pass with a list of 2 shares the PEs after its first fork. Its two paths then
live in slots 0 and 1. The path in slot 0 uses the PEs of slots 0 to 3 and the
path in slot 1 those of slots 4 to 7, so each path computes 32 LLR pairs a cycle
on every f and g, whatever the stage. PE group k of a path computes word 4w + k
of the path's stage, where w counts words of 32 LLRs. The walk shares only when
the pass's list is ``ListShort`` and exactly slots 0 and 1 are active, so an L =
8 pass never shares and keeps its cycles. For example, an f into a Rate-0 node of
128 LLRs takes 16 cycles with one slot's PEs, 2 when lent and 4 when shared.

Everything that feeds the PEs follows the width. The LLR memory reads four words
of the block that the path's pointer names (blocks 0 and 1 only, since the two
paths never point elsewhere), and the root reads four channel words. The partial
sums are read at 32 lanes. A shared write puts four words into the writer's own
block, and a stage of fewer than 32 LLRs takes only the lanes inside it. The
capture of slots 0 and 1 takes all 32 lanes of a shared write and adds them into
the penalty sums in the next cycle, as a plain capture does with 8, so Rate-0,
REP, Rate-1 and SPC nodes are ready in the same cycle after their last word as in
an L = 8 pass.

The drain rules are counted in shared words. A stage of at most 32 LLRs a half
is one word and feeds the next f straight from the PEs. The forward then passes
the upper half of what the path's four groups wrote to the groups that need it
(for a next f of 16 LLRs a half, groups 2 and 3 hand their outputs to groups 0
and 1 as the b operands). A stage of four or more words chains through the
memory. A stage of two words (64 LLRs a half) would need a drain cycle, so the
next f takes its a half from the memory, where the first word landed a cycle
earlier, and its b half straight from the PEs. That saves six cycles of a pass at
K = 164 and N = 512. Only the single bits at the bottom of the tree still drain.
The sharing puts one more select in front of the PE operand registers and of the
partial sums' register.

Every decision runs one pass of the list. The candidate metrics go into the
three sorter stages, and in the fourth cycle the survivors are placed into slots
and normalized, so a leaf or REP fork takes 4 cycles. The placement also goes out
registered once more, for the partial sums, the pointer tables and the CRC event.
Inside a Rate-1 or SPC node the next fork is launched in the placement cycle
itself, because the child metrics of every candidate for the next fork are
prepared a cycle ahead, so those forks take 3 cycles each. A frozen leaf or a
Rate-0 node offers only the bit-0 candidates, and the walk goes on without
waiting for its pass. When the engine takes a job it copies the sixteen entries
of the job's level (a 5:1 select on the AL code of the job) into its own table
register, so the five tables from the register block are not read again during
the decode. The metric-stop threshold of a node is ready two cycles
after the walk reaches it, and the room left under it is registered ahead of the
placement, so the stop is a single compare against the best survivor.

The fast build takes the placement that ends a node in the list's own cycle
rather than from the register. That puts the placement and the partial-sum
update in one cycle, which saves a cycle on every such node and is needed for
the N = 512 budget. This path is timed in the engine build at N_MAX = 128 (see
Engine timing) but not yet at full size.

Behind the two-entry queue of ``hnd_scl_evtq``, ``hnd_crc`` keeps its own
eight-entry queue and applies one event a cycle. Its interleaver walk scans the
164-entry pattern eight entries a cycle and supplies up to eight bit positions a
cycle. The fetch stage registers the head event with its positions, and the apply
stage updates every slot from that register in the next cycle, so the only nets
between the two are the batch register's outputs. After the end event the final
check takes three stages, and the result stage offers its beats back to back.
Once loaded, the result stage ignores the abort, which is what makes the
engine-to-result handshake the cut point.

The queue of ``hnd_crc`` does not fill in a decode, whatever the job. ``hnd_crc``
applies the event at its head in the cycle it arrives, with two exceptions. After the
end event the apply stage holds until the final result is taken, and no event of the
job comes after the end. Otherwise the head waits only for its bit positions (one for
the fork of a single bit or REP node, up to eight for a bits event), and while it
waits the walk issues a group of eight pattern entries every cycle. The PBCH
hypothesis, the eight RNTIs and the distributed checks cost nothing here, because the
apply stage takes every event in one cycle. The controller sends at most one event a
cycle. Its forks follow list placements, which are at least three cycles apart, and a
Rate-1 or SPC node sends at most four bits events after its last fork. The next node
launches no earlier than two cycles after the last placement of a node (three cycles
for a single bit, which needs a drain cycle) and not before the bits are out, and the
first node of a job launches no earlier than three cycles after the start event.

A head waits long only where the groups ahead of the walk hold few of the K
positions. At K = 41, for example, groups 9 to 11 hold none and groups 12 to 14 hold
six. A Rate-1 node of 32 bits at the start of the code sends its four bits events
while the walk crosses them, and with a two-bit Rate-1 node and a single bit behind
them the queue holds five events. ``python3 -m dv.model.crc_queue`` finds the worst
case for every K from 25 to 164 in about 30 seconds. It steps the queue and the walk of
``hnd_crc`` cycle by cycle against a controller that keeps only the limits above,
with no frozen nodes and no walk cycles, and it searches every sequence of nodes. The
plain build sends forks of single bits only, so the search covers it too, and the jobs
that come through ``hnd_top`` carry codes of the decoder specification, which are
among the sequences searched.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - K
     - Most events in the queue of ``hnd_crc``
   * - 25 to 30
     - 2
   * - 31 to 40
     - 4
   * - 41 to 56
     - 5
   * - 57 to 83
     - 4
   * - 84 to 164
     - 3

So ``evt_ready`` falls only while the apply stage is held, and the stall of
``hnd_scl_evtq`` stays for that case. Its cover point ``c_evt_stall`` is reached
only in the ``crc_hold`` run of the engine testbench, which holds the apply stage by
force, and every other run of the engine benches fails if the queue fills. In those
runs the queue held at most four events, with an SPC or Rate-1 root node at N = 32
(K = 31 and 32), the node for which the search also gives four at K = 31.

Passes of a job
~~~~~~~~~~~~~~~

With the adaptive list built in (``AdaptiveList``, fast build only), a job can take two
passes on the same channel buffer. The controller latches ET_ENABLE, AL_ENABLE and
MARGIN_THRESH in the cycle it takes the job, the cycle of the table copy request, and
uses only these copies until the job retires. A job with AL_ENABLE clear is one pass with
the full list, exactly as in a build without the feature.

The list size of the pass is ``list_q`` of ``hnd_scl_ctrl`` (``list_e``, ``ListShort``
or ``ListFull``), and it goes out as ``list_o`` for the walk and the PE sharing. In a
short pass only slots 0 and 1 are ever live. The sorter is the same, because its strict
order (metric, then candidate number 2s + b, inactive candidates last) already puts the
best two of a list of two first, so a short sort only keeps two survivors instead of
eight. The placement needs no change either, because with two survivors a slot whose
both candidates survive always finds slot 0 or 1 free. A Rate-1 node forks once (min(L -
1, size) with L = 2) and an SPC node forks once after its parity step (min(L, size) - 1),
which ``hnd_scl_fork`` takes from ``list_e``. ``hnd_crc`` needs nothing new, since it
follows the active mask of every event.

When the first pass ends, at its final check or at a stop, the controller waits in
``StGate``. ``hnd_scl_gate`` registers the accept (some match with a margin at or above
the latched MARGIN_THRESH), the lowest live metric and the gate entry times the mean
channel magnitude. A cycle later it compares the unnormalized best metric U (the
normalization sum plus the lowest live metric, 17 bits so that it cannot wrap) with
(entry x mean) / 16, the same fixed point as the metric stop. The job escalates when no
match is accepted and either the entry is 4095 or U <= (entry x mean) / 16. An entry of
4095 sets no limit even when the mean is 0. A first pass ended by the metric stop goes
to the gate like any other miss. The lowest live metric is always 0 there, because
every list pass normalizes, and an assertion checks this.

The margin of each of the nine hypotheses is compared with the latched MARGIN_THRESH
once, in ``hnd_scl``, on the final check that ``hnd_crc`` holds on offer. The gate ORs
the flags of the matches, and the result stage registers them as the ``accept`` field of
the beats. The gate cannot take them from the result stage's registers instead, because
that stage is loaded only after the gate has decided, and never for a first pass that
escalates.

The decision is out three cycles after the pass ends. If the pass accepts a match, or the
gate does not let the job through, the first pass's result is loaded as usual. Otherwise
the controller flushes ``hnd_crc`` and the event queue, and in ``StRestart`` one cycle
later starts the second pass from the root with a clean list, normalization sum and CRC
state. The controller decodes this root start and that of a new job from one condition,
and only a new job requests the table and latches the job's settings, so the copy made
at the job start serves both passes. The load of the next job into the other channel buffer goes on
meanwhile. An abort or a reset in either pass drops the job as before.

Only the last pass produces beats. They carry these fields in addition to those of
release 1.1:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Value
   * - ``accept``
     - Match beats: the margin is at or above the latched MARGIN_THRESH.
       ``hnd_result`` writes a match beat only when it is set.
   * - ``list``
     - List size of the pass that produced the beat.
   * - ``al_enabled``
     - Latched AL_ENABLE, recorded in every build.
   * - ``escalated``
     - The job ran a second pass.
   * - ``cycles``
     - From the cycle after the job was taken to the result load of the last
       pass, so it covers both passes, the gate and the restart.

A short pass with early termination on must end exactly where the model ends it, since
the gate reads the list at that point. In a full pass the controller sees the marks of
``hnd_crc`` a few cycles late, and the list may have taken more normalizations by then,
which would change U. So in a short
pass with early termination each list pass is launched only once the event queue and
``hnd_crc`` are empty, and an all-failed list is seen before the next normalization.
The wait costs little, because the walk to the next node mostly covers it. A deferred
Rate-0 pass can then come long after the walk has left its node, so every capture bank
of ``hnd_scl_node`` records whether its node was captured with borrowed PEs, rather than
taking that from the walk at the detach.

The ``al_cycles`` run of ``unit/engine_fast`` measures the cycles of each pass at N =
512, on noise-only jobs of every DCI K from 36 to 164 at the three levels, with early
termination off and every job escalating. The first pass includes the gate and the
restart.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Pass
     - Worst cycles
     - K
     - Limit
   * - L = 2
     - 408
     - 164
     - 450
   * - L = 8
     - 791
     - 164
     - 800

The L = 2 pass meets its limit only because its two paths share the PEs. With each
path on the eight PEs of its own slot the same run measured 561 cycles.

Reliability order
~~~~~~~~~~~~~~~~~

A Rate-1 or SPC node forks at most L times, so each path needs only the first
eight of its positions in (\|alpha\|, index) order. ``hnd_scl_rank`` finds
them in the two cycles after the node's last LLR word is captured, one instance
per path slot. In the first cycle each group of eight LLRs is sorted by an
odd-even merge network (19 compare-exchanges in six layers), and each pair of
sorted groups is cut to its eight smallest by comparing entry i of one group
with entry 7 - i of the other. The two halves left are bitonic and are
registered. In the second cycle each half is sorted by a three-layer bitonic
network, and the halves are merged by counting: entry i of one half goes to
place i + c, where c is the number of entries of the other half that come
before it. Only the 36 pairs whose indices add up to less than eight are
compared, because no other pair can both end among the first eight.

The compares inside the sorting networks take the magnitude with the position
index below it. No two keys are then equal, and the tie rule of the decoder
specification needs no logic of its own. The cut and the merge compare entries
of two groups or halves whose indices do not overlap, so there the magnitudes
alone decide, and an equal magnitude keeps the entry of the lower group or half.
A lane outside a node of fewer than 32 lanes keys as magnitude 127, and since
its index is above every lane of the node it still sorts after them. In a node
of n < 8 lanes, place r >= n therefore holds lane r, which goes out with its
own magnitude. For example, a 4-lane SPC node with magnitudes 5, 2, 2 and 9
gets the order 1, 2, 0, 3, and places 4 to 7 hold lanes 4 to 7. The lane mask
is registered inside each instance, which is safe because the node's size is
set at least a cycle before its last word arrives (``a_mask_settled``).

In the cycle after the second step, each slot's order is loaded into
``hnd_scl_fork`` and its hard decisions into ``hnd_scl_beta``, and from then on
the two follow the slots through every placement together. ``hnd_scl_fork``
gives ``hnd_scl_beta`` the fork position and the least reliable position of
every slot, and reads back the registered decisions for the costs of the next
fork. Nothing between the two is registered. We keep them apart so that each
can be laid out alone, because together they are too large for one layout.

Memories
--------

.. list-table::
   :header-rows: 1
   :widths: 28 40 32

   * - Memory
     - Size
     - Built as
   * - CCE store
     - 2 halves x 2,048 words x 96 bits (256 CCEs of 8 words, word 7 unused),
       196,608 bits a half
     - ``hnd_ram_1p``, on ASAP7 three fakeram7_2048x39 macros a half
   * - Valid maps
     - 2 x 256 bits
     - Flops
   * - Configuration banks
     - 2 x 1,963 bits (count 7, 4 carriers x 185, 64 entries x 19)
     - Flops
   * - Job table and entry state
     - 64 jobs with a 21-bit key, 64 entries x 4 size positions of job index
       and pending bit, about 6 kbit in all
     - Flops
   * - Code descriptor cache
     - 8 x 545 bits (n, E, K, A, mode, 512-bit info mask)
     - Flops
   * - Combine buffer
     - 16 banks x 32 x 8 bits
     - Flops
   * - Channel buffers
     - 2 per engine x 512 x 8 bits
     - Flops
   * - LLR memory
     - 8 paths x 511 x 8 bits per engine
     - Flops
   * - Partial sums, pointers, CRC state
     - about 6 kbit per engine
     - Flops
   * - ROMs
     - reliability 1,024 x 10, input interleaver 164 x 8, sub-block pattern
       32 x 5, CRC24C columns
     - Case tables generated from the standard's tables, with their generator

Each half of the store is written by one side and read by the other, never both,
so one-port macros without a write mask are enough. Keeping the word address as
{CCE, beat} wastes word 7 of every CCE but needs no address arithmetic on the
stream side. The LLR memory is by far the largest block of flops, about 32,700
bits per engine. The full default build has 153,301 flops after synthesis
(``make synth``).

None of the flop arrays is a one-read, one-write RAM, so none of them maps onto
a two-port register-file macro. The combine buffer is read at 16 addresses in one
cycle by the deinterleaver, the channel buffers serve two root reads
and the wide read of a path that borrows every PE in one cycle, the LLR memory
is read and written by all eight paths at once (or eight words of one block, or
four words of each of two blocks), and the code descriptor cache is
compared in parallel and sets scattered bits of one mask while another entry is
read.

The combine buffer holds y in rate-matched order and is read out in natural
order, so one output word of 16 LLRs gathers LLRs from up to 16 different combine
words. We split the buffer into 16 banks of 32 LLRs, one per lane. Lane l of combine
word u is kept in bank l XOR x(u), where x is a 32-entry table that
``scripts/gen_tables.py`` finds from the sub-block pattern and writes into
``hnd_tables.sv``. The table is chosen so that the 16 LLRs of every output word lie
in 16 different banks at every N, and an elaboration check of ``hnd_ratercv``
fails if they do not. The combine then writes one word a cycle to the same address
in every bank through a lane swap, and the deinterleaver reads one LLR from each
bank at its own address and hands it to its lane through a 16 x 16 crossbar. For
example, at N = 32 output word 0 takes y[0..8], y[10], y[12], y[14] from combine
word 0 and y[16], y[18], y[20], y[22] from word 1 (x = 13), which land in banks 0 to
8, 10, 12, 14 and 13, 15, 9, 11. Reading the buffer directly would take a
32-way choice of five-way choices (one per N) in every lane.

Cycle budgets
-------------

A 125 us slot at 333 MHz is 41,625 cycles, and the target is 41,600. The
throughput case is 64 decodes of N = 512 with early termination off, on the
default build with two engines. We count from the strobe.

.. list-table::
   :header-rows: 1
   :widths: 44 14 42

   * - Step
     - Cycles
     - Basis
   * - Slot turn
     - 16
     - At most, including the rate-recovery drain. The previous slot's records
       are long gone in this case, so the walk starts at once.
   * - Walk
     - 256
     - 64 entries x 4 sizes, one request a cycle.
   * - Bucket pass
     - 64
     - One job a cycle.
   * - First code miss
     - 140
     - 1,024 ROM entries at 8 a cycle is 128, plus set-up.
   * - First load (AL16)
     - 174
     - 7 x 16 + 512/16 + 30.
   * - Engine 0 starts
     - 650
     - Sum of the above.
   * - Engine 1 starts
     - 824
     - One load later.
   * - 32 decodes on engine 1
     - 25,600
     - 32 x 800.
   * - Last records
     - about 100
     - Up to 64 one-beat records after the last retire.
   * - Total
     - about 26,550
     - 64% of the slot, some 15,000 cycles to spare.

Rate recovery takes 7 x AL + N/16 + 30 cycles for a job: seven store reads per
CCE, N/16 channel-buffer writes and about 30 cycles of pipeline and set-up.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - AL
     - N
     - Load cycles
   * - 1
     - 128
     - 7 + 8 + 30 = 45
   * - 2
     - 256
     - 14 + 16 + 30 = 60
   * - 4
     - 512
     - 28 + 32 + 30 = 90
   * - 8
     - 512
     - 56 + 32 + 30 = 118
   * - 16
     - 512
     - 112 + 32 + 30 = 174

Two engines at 800 cycles a decode need one load every 400 cycles. Code
construction of the next job overlaps the current load, so even a cache miss on
every job (140 cycles) next to the longest load (174 cycles) keeps well inside
that. Each engine has two channel buffers, so the next job is loaded while the
current one decodes and an engine never waits for its input after the first
load.

The engine's own budget of 800 cycles for N = 512 is the tightest. For K = 164
we estimate about 245 cycles of f/g traversal, about 125 forks at one per 4
cycles (one per 3 inside Rate-1 and SPC nodes), some 380 cycles, and about 80
cycles of node overhead, some 720 in all. This estimate is checked on the model
before the engine RTL is fixed. Early termination must bring noise-only decodes
to 40% of a full decode on average, which is 320 cycles at 800.

The budgets hold for the default build only. A one-engine build needs 64 x 800 =
51,200 cycles for the throughput case, so about 51 decodes of N = 512 fit in a
slot and the rest are dropped at the strobe. Without fast nodes every node
splits down to single bits, and the f/g work alone for N = 512 with 8 PEs per
path is about 1,300 cycles. With the forks a decode then takes roughly 2,000
cycles, and about 40 decodes of N = 512 fit in a slot with two engines.

The figures in this section are estimates, apart from those under Measured
figures. The slot total and the per-decode cycles are for the top-level
throughput test to measure (beat 3 of each descriptor carries the decode
cycles).

Measured figures
----------------

The unit testbenches measure these figures on their own unit, over every seed
in their run lists, in ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 40 22 18 20

   * - Figure
     - Measured
     - Budget
     - Testbench
   * - Strobe to the first job offer, 64 entries of 4 sizes (256 requests),
       scheduler idle at the strobe
     - 303 to 305 cycles
     - 320 (turn, walk and bucket pass)
     - ``dv/unit/sched``
   * - Code descriptor miss, job taken to descriptor offered, one job at a
       time with the output free, 2,618 (K, E) cases
     - 45 to 138 cycles
     - 140
     - ``dv/unit/code``
   * - Rate recovery, job taken to ``load_done``, longest of the random jobs
       that were not held up, for AL1 (N = 128), AL2 (N = 256) and AL4, AL8,
       AL16 (N = 512)
     - 25, 41, 70, 98, 154 cycles
     - 45, 60, 90, 118, 174
     - ``dv/unit/ratercv``

The engine and the whole slot are measured by the engine testbenches
(``dv/unit/engine_fast`` for the default build, ``dv/unit/engine`` for the plain
build) and by the top-level ``throughput`` case, all run by ``make test``. The
benches also judge the budgets: the ``cycles`` run fails if any decode of
N = 512 (every DCI K in the default build) takes more than 800 cycles, and the
``throughput`` case fails if its slot takes more than 41,600 cycles from the
strobe to the last status record or one of its decodes more than 800. The plain
build misses both, so its two runs are listed as known failures.

.. list-table::
   :header-rows: 1
   :widths: 40 22 18 20

   * - Figure
     - Measured
     - Budget
     - Testbench
   * - One decode, N = 512, DCI K from 36 to 164, early termination off,
       default build
     - 326 to 790 cycles
     - 800
     - ``dv/unit/engine_fast``
   * - One decode, N = 128 and N = 256, DCI K, early termination off, default
       build
     - 168 to 357 and 244 to 566 cycles
     - none
     - ``dv/unit/engine_fast``
   * - One decode, N = 512, plain build
     - 2,729 to 3,184 cycles
     - none
     - ``dv/unit/engine``
   * - 64 decodes of N = 512, strobe to the last status record, default build
     - 18,074 cycles
     - 41,600
     - ``dv/top`` case ``throughput``
   * - The same, no-early-termination build
     - 18,074 cycles
     - 41,600
     - ``dv/top/no_et`` case ``throughput``
   * - The same, one-engine build
     - 35,755 cycles
     - none
     - ``dv/top/one_engine`` case ``throughput``
   * - The same, plain build
     - 94,402 cycles
     - 41,600
     - ``dv/top/plain`` case ``throughput``
   * - 64 noise-only decodes of N = 512 with the adaptive list enabled, every
       job escalating, early termination off, default build
     - 38,612 cycles
     - 41,600
     - ``dv/top`` case ``al_throughput``

The rate-recovery figures fit 7 x AL + N/16 + 10 cycles (one more at AL2), so
the 30 cycles of set-up in the budget leave about 20 to spare. A code cache hit
is checked to take at most 4 cycles, and its exact figure is not logged.
The rate-recovery and code-descriptor figures were measured on the release 1.0
RTL, and the PBCH decode of release 1.1 left those units unchanged. Both benches
give the same figures on the release 1.2 RTL of commit 33e74ab.

The accuracy, false-alarm and early-termination figures of ``make figures`` are
given with their method in the decoder specification (Hunedoara-SCL Decoder,
Measured figures).

Cover points
------------

The cover points of the test plan are ``HND_COVER`` statements in the unit that
sees each event, and every name ends in ``_C``. The units also hold cover points
of their own for corner cases of their internals, named ``c_`` and the event
(for example ``c_evt_stall`` in ``hnd_scl_evtq``, a full CRC event queue).
The PBCH points of the test plan are in the top-level testbench instead (see
below). ``make coverage`` requires every ``HND_COVER`` of the units and of the
testbench to be hit.

.. list-table::
   :header-rows: 1
   :widths: 18 36 46

   * - Unit
     - Points
     - Event
   * - ``hnd_result``
     - ``Al1NotDetected_C`` to ``Al16Dropped_C``, one per aggregation level
       and outcome
     - A status record of a walked entry that is valid and has all its CCEs
       is taken for writing.
   * - ``hnd_result``
     - ``DescRingWrap_C``, ``StatRingWrap_C``
     - A record is issued to ring position 0 after at least one full lap.
   * - ``hnd_code``
     - ``ModeRepeat_C``, ``ModePuncture_C``, ``ModeShorten_C``
     - A job leaves with that rate-matching mode.
   * - ``hnd_code``
     - ``CacheHit_C``, ``CacheMiss_C``
     - A lookup hits or misses the descriptor cache.
   * - ``hnd_scl_nodeseq``
     - ``NodeRate0_C``, ``NodeRate1_C``, ``NodeRep_C``, ``NodeSpc_C``,
       ``NodeSplit_C``
     - The controller takes a node of that class (fast build only).
       ``NodeSplit_C`` counts nodes below the root, whose parent was split.
   * - ``hnd_scl_ctrl``
     - ``MetricStop_C``, ``AllFailedStop_C``
     - A decode ends early on the metric stop, or with every path marked
       failed.
   * - ``hnd_ingest``
     - ``BothHalvesHeld_C``
     - The stream waits while the ingest half is sealed and the decode side
       still holds the other half.
   * - ``hnd_csr``
     - ``IrqSlotDone_C``, ``IrqDescWritten_C``, ``IrqRingOverflow_C``,
       ``IrqBusError_C``, ``IrqStreamError_C``, ``IrqOverrun_C``
     - The interrupt cause is set.

The PBCH events are seen only across the ports, for example a status record
together with the table that software committed, or a descriptor together with
the record of the entry that it names. So we place these points in a monitor of
the top-level testbench (``tb_top_cover``), which watches the APB, the slot
strobe and the W channel. It keeps its own copy of both configuration banks from
the APB writes, copies the shadow into the active bank at each turn, and numbers
the slots by the turns since reset. It cannot see the swap cycle, so it ignores
every strobe within 16 cycles of a turn. The one-engine and no-early-termination benches are built with cover
points alone, so that the points of those builds count as well.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Points
     - Event
   * - ``PbchRecDetected_C``, ``PbchRecNotDetected_C``,
       ``PbchRecEarlyTerm_C``, ``PbchRecDropped_C``
     - The record of a walked PBCH entry has that outcome. Not detected and
       dropped count only for a valid entry with all its CCEs.
   * - ``PbchRecFormInvalid_C``, ``PbchRecRangeInvalid_C``,
       ``PbchRecMissingCce_C``, ``PbchRecLostDesc_C``
     - A PBCH record has pbch_form, cce_range without pbch_form,
       missing_cce, or lost_desc.
   * - ``PbchDescEtOn_C``, ``PbchDescEtOff_C``
     - A PBCH descriptor has early_build and et_enabled set, or et_enabled
       clear.
   * - ``PbchDescNoEtBuild_C``, ``PbchDescOneEngine_C``
     - A PBCH descriptor has early_build clear, or comes after a BUILD read
       that gives one engine.
   * - ``PbchSharedJob_C``
     - A PBCH entry and an AL8 PDCCH entry that selects a 32-bit size, on the
       same carrier and first CCE, both get records of valid entries with all
       their CCEs in one slot.
   * - ``PbchSharedLostOneKind_C``
     - In such a pair, one record has lost_desc and the other does not.
   * - ``PbchDescOnPdcchEntry_C``, ``RntiDescOnPbchEntry_C``
     - The entry field of a PBCH descriptor names a PDCCH entry, or that of an
       RNTI descriptor names a PBCH entry.
   * - ``PbchSlotWithDci_C``
     - A slot has a PBCH descriptor and an RNTI descriptor.
   * - ``PbchRegionEnd_C``, ``PbchStoreEnd_C``
     - A valid PBCH entry with all its CCEs ends exactly at the carrier's
       CCE_COUNT, or at store address 256.
   * - ``PbchStrobePending_C``
     - A turn starts while a PBCH entry of an older slot (AL8, SIZE_MASK 0) has
       no record yet.
   * - ``PbchResetPending_C``, ``PbchResetInDescriptor_C``
     - Reset is asserted while such an entry has no record, or while a PBCH
       descriptor has some but not all of its W beats accepted.

Build options
-------------

.. list-table::
   :header-rows: 1
   :widths: 22 16 62

   * - Option
     - Default
     - Effect
   * - ``NumEngines``
     - 2
     - Number of ``hnd_scl`` instances, 1 or 2. A parameter of ``hnd_top``.
   * - ``FastNodes``
     - 1
     - Rate-0, Rate-1, REP and SPC nodes. Without them every node splits. A
       parameter of ``hnd_top``.
   * - ``EarlyTerm``
     - 1
     - Distributed-CRC checks and the metric stop. Without them only the final
       check runs. A parameter of ``hnd_top``.
   * - ``AdaptiveList``
     - 1
     - The first pass with a list of 2, the escalation gate and the second
       pass (Passes of a job). Off whenever ``FastNodes`` is 0. A parameter of
       ``hnd_top``.
   * - ``NMax``
     - 512
     - Sizes every engine memory. A package constant, changed only for layout.

Each option leaves its logic out entirely, and the BUILD register reports all
five. The shipped builds are the default and the four builds that each leave
out one option (one engine, no fast nodes, no early termination, no adaptive
list). Every shipped
build is linted, elaborated and tested. Because forks and metrics are the same
with early termination on and off, the same vectors give the same descriptors in
both, except for decodes that the metric stop ends.

Layout plan
-----------

The full default build, 1,537,587 cells after synthesis (``make synth``), is far
past the 40,000 cells that the layout flow takes as one block, so we split the
work. ``make synth``
synthesizes and times the full default build. ``make pnr`` lays out the units
one by one, smallest first, each alone with its ports as the block boundary.
``hnd_csr``, ``hnd_csr_mstop``, ``hnd_result``, ``hnd_ratercv``, ``hnd_code``
and ``hnd_ingest`` (with its six macros) are laid out at full size. Three builds
are laid out at a reduced size, set by a define that only their layout build
passes and that overrides one package constant and nothing else:

.. list-table::
   :header-rows: 1

   * - Build
     - Define
     - Shipped
     - Layout
   * - ``hnd_sched``
     - ``HND_TABLE_DEPTH``, ``HND_NUM_JOBS``
     - 64 entries, 64 jobs
     - 16 entries, 16 jobs
   * - ``hnd_scl``
     - ``HND_NMAX``
     - N_MAX = 512
     - N_MAX = 128
   * - ``hnd_scl_llrslice``
     - ``HND_NMAX``
     - N_MAX = 512
     - N_MAX = 64

The scheduler comes to 75,795 cells at full size (``make pnr``, at the
floorplan). Its reorder buffer holds a job link and four flags per entry and
size, and its job table compares every job key at each link, so both grow
linearly with their depths. At 16 and 16 it synthesized to 24,146 cells with
3,616 flops on the release 1.0 RTL, and to 25,105 cells on release 1.1
(synthesis step of ``make pnr-sched``). Every structure is still
there (the walk, the merge of entries that name the same CCE set, the priority
buckets, the drop path and the reorder buffer), and the in-flight limit of 16 is
unchanged. The engine is laid out with its sorter, path memory and CRC unit and
every other parameter as shipped. At 128 the LLR memory shrinks to 8 x 127 x 8
bits, while the fast-node units, sized by the 32-leaf limit, stay as shipped
(N_MAX = 64 leaves the channel buffer's word index without a bit, so 128 is the
smallest size that builds). The reduced builds are layout vehicles and not
shipped builds, because the reduced engine decodes only codes up to N_MAX and
the reduced scheduler takes only 16 entries a slot. The LLR memory alone was
still 58,106 cells at 128, so its build takes N_MAX = 64 (36,674 cells on the
release 1.1 RTL), where its word index keeps two bits. With the PE sharing it
is laid out as one of its two bit slices (see below).

Note that the engine build does not fit the flow here even at N_MAX = 128. Its
netlist has 399,407 cells (``make synth SYNTH_BUILDS=engine``), and the node
datapath alone takes 170,305 of them. The node is sized by the 32-leaf limit and
not by N_MAX, so no smaller N_MAX brings the engine near the 30,000 cells that
route in about an hour on this flow. ``make pnr`` therefore lays out the
engine's units one by one at N_MAX = 128, the LLR memory's bit slice at 64,
and the engine build stays out of the default list. Every module of the engine
has a build except the wrappers: ``ctrl`` (with ``hnd_scl_walk`` and
``hnd_scl_evtq``), ``list`` (with ``hnd_pmsort``), ``pe``, ``llrslice``,
``chbuf``, ``mstop``, ``pathmem``, ``psum``, ``nodeseq``, ``sclresult``, the five parts of ``hnd_crc``
(``crcpos``, ``crcfetch``, ``crcapply``, ``crcpayload`` and ``crcfinal``) and the parts of the
node datapath (``rank`` and ``nodecap``, one instance each of eight, ``beta``
and ``fork``). Left out are the wrapper gates of ``hnd_crc``, the set-up and
capture banks of ``hnd_scl_node`` (2,004 cells) and the wiring of ``hnd_scl``
and of ``hnd_scl_llrmem``, which has no gates of its own.

The builds of ``make pnr`` are listed below. Cell counts are from the synthesis
step (``make pnr-synth``) on the release 1.1 RTL, and the layout results are
those of the last run of each build.

.. list-table::
   :header-rows: 1
   :widths: 12 18 36 12 22

   * - Build
     - Module
     - Covers, at size
     - Cells after synthesis
     - Layout result
   * - ``csr``
     - ``hnd_csr``
     - APB decode, registers, counters and the configuration banks
     - 23,149 (after the split)
     - passes (release 1.0 RTL)
   * - ``csrmstop``
     - ``hnd_csr_mstop``
     - stop tables, class boundaries and gate thresholds with the engines'
       read port
     - 29,755 (after the split)
     - not laid out
   * - ``result``
     - ``hnd_result``
     - status records
     - 8,583
     - passes (release 1.0 RTL)
   * - ``ratercv``
     - ``hnd_ratercv``
     - rate recovery with the banked combine buffer
     - 34,295
     - global routing with no overflow, detailed routing not finished
       (earlier RTL)
   * - ``code``
     - ``hnd_code``
     - code descriptors with the new mask write
     - 30,145
     - global routing with no overflow, detailed routing not finished
       (earlier RTL)
   * - ``ingest``
     - ``hnd_ingest``
     - CCE store with its six fakeram7_2048x39 macros, hold repaired to 60 ps
     - 3,011
     - passes
   * - ``sched``
     - ``hnd_sched``
     - scheduler at 16 entries and 16 jobs (64 and 64 shipped)
     - 25,105
     - passes (third run, release 1.1 RTL)
   * - ``ctrl``
     - ``hnd_scl_ctrl``
     - decode controller with its walk (``hnd_scl_walk``) and CRC event queue,
       fast nodes and early termination on
     - 6,055
     - passes
   * - ``list``
     - ``hnd_scl_list``
     - path list with its sorter (``hnd_pmsort``)
     - 20,254
     - passes
   * - ``pe``
     - ``hnd_scl_pe``
     - the 64 f/g processing elements, which have no clock, so the SDC times
       their ports against a virtual clock
     - 15,384
     - passes
   * - ``llrslice``
     - ``hnd_scl_llrslice``
     - one of the two bit slices of the LLR memory at N_MAX = 64, 8 x 63 x 4
       bits, with the PE sharing
     - 22,621 (after the split)
     - not laid out (the whole memory stopped in the first detailed-routing
       pass, earlier RTL)
   * - ``crcpos``
     - ``hnd_crc_pos``
     - interleaver walk of the CRC unit
     - 14,744
     - passes
   * - ``crcfetch``
     - ``hnd_crc_fetch``
     - event queue and fetch stage of the CRC unit
     - 11,156
     - passes
   * - ``crcapply``
     - ``hnd_crc_apply``
     - apply stage of the CRC unit, the path state of eight slots
     - 13,164 (after the split)
     - passes (release 1.2 RTL)
   * - ``crcpayload``
     - ``hnd_crc_payload``
     - payload register of the apply stage
     - 28,793 (after the split)
     - not laid out
   * - ``crcfinal``
     - ``hnd_crc_final``
     - final CRC check, pins one track apart
     - 16,032
     - passes
   * - ``rank``
     - ``hnd_scl_rank``
     - reliability order of one path
     - 12,079
     - passes
   * - ``nodecap``
     - ``hnd_scl_nodecap``
     - LLR capture, hard decisions and penalty sums of one path slot
     - 3,352
     - passes
   * - ``beta``
     - ``hnd_scl_beta``
     - decisions of every slot, with their placement and the decided node
     - 20,848
     - stopped before detailed routing
   * - ``fork``
     - ``hnd_scl_fork``
     - order, fork count and fork costs of every slot
     - 26,155
     - passes
   * - ``nodeseq``
     - ``hnd_scl_nodeseq``
     - fast-node sequencer
     - 1,140
     - passes
   * - ``mstop``
     - ``hnd_scl_mstop``
     - metric-stop threshold
     - 3,791
     - passes
   * - ``pathmem``
     - ``hnd_pathmem``
     - pointer tables of the path slots
     - 2,684
     - passes
   * - ``sclresult``
     - ``hnd_scl_result``
     - result beats of a finished job
     - 7,583
     - passes (release 1.2 RTL, before its margin flags moved out)
   * - ``psum``
     - ``hnd_scl_psum``
     - partial sums of every stage per path slot
     - 19,506
     - passes
   * - ``chbuf``
     - ``hnd_scl_chbuf``
     - the two channel buffers
     - 22,673
     - stopped in the second detailed-routing pass

The engine build itself (``PNR_BUILDS=engine``) is kept but left out of the
default list. The fast-node datapath (``hnd_scl_node``) was 171,542 cells in one
piece at N_MAX = 128, 71,646 of them outside its eight ranks (synthesis step with
the ranks kept through ``HND_KEEP``). So the rest of it now sits in three modules
with a build each: ``nodecap`` (one per path slot), ``beta`` and ``fork``. Their
counts are from the RTL of that split, which is newer than release 1.1. The
registers and their resets are unchanged, and the split was checked as described
in the verification document (Hunedoara-SCL Verification, Checks outside the make
targets).

The PE sharing of a list of 2 adds logic to five of these units, and their builds
set it on (``AdaptiveList=1``, and ``CapLanes=32`` for ``nodecap``, which is then
the capture of slot 0 or 1). The synthesis step alone (``make pnr-synth-<build>``)
on that RTL gives the counts below, and the layouts that have run on it are given
after the table.
The whole LLR memory came to 45,762 cells at N_MAX = 64 with the sharing, past the
40,000 that one build may take, against 36,359 for the same RTL built without it.
Most of the difference is the four-word reads of blocks 0 and 1 and the select in
front of the operand registers. The memory is therefore laid out as one of its two
bit slices (see below).

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Build
     - Cells
     - With the sharing
   * - ``llrslice``
     - 22,621
     - four-word reads and writes of blocks 0 and 1 in one bit slice,
       N_MAX = 64
   * - ``llrmem``
     - 45,762
     - the whole memory before the split, N_MAX = 64 (43,707 after it)
   * - ``psum``
     - 21,357
     - 32-lane reads of slots 0 and 1
   * - ``nodecap``
     - 8,773 (5,457 at N_MAX = 512 with the adder tree)
     - 32-lane capture and penalty sums
   * - ``chbuf``
     - 20,521
     - four-word root reads
   * - ``ctrl``
     - 5,739
     - sharing and the forwarded b half in ``hnd_scl_walk``

We split the LLR memory by bits. The memory only moves LLRs between its flops,
the channel inputs and the PEs and never computes with them, so each bit position
of the LLRs can sit in its own copy of the memory as long as every copy sees the
same controls. ``hnd_scl_llrmem`` now holds two ``hnd_scl_llrslice``
instances, one for the low four bits of every LLR and one for the high four, and
nothing but the wiring between them and its ports. Each slice has the whole read
and write logic, so both decode the stage, word and pointer selects. After
synthesis at N_MAX = 64 with the sharing, ``llrslice`` has 22,621 cells
(``make pnr-synth-llrslice``), 2,528 of them flops. The ``llrmem`` build of the
whole memory is kept but left out of the default list. Synthesized as one block,
the two slices come to 43,707 cells with 5,056 flops
(``make pnr-synth-llrmem PNR_BUILDS=llrmem``).

``nodecap`` passes ``make pnr`` with the 32 lanes and the penalty sums as an adder
tree (commit b94f6e8, ``make pnr-nodecap PNR_CORES=2``). The hook set 47 ps from
``alpha_o[245]`` (clock at 74.6 ps at BC and 122.6 ps at WC), the hold repair put
954 buffers on 525 end points, and detailed routing left 1,494, 187, 79 and then no
violations in 18 minutes at a peak of 2.8 GB. All 7,413 nets are routed with no
router DRC violation, setup slack is +1,076.3 ps at WC and +1,639.8 ps at BC, hold
slack +53.5 ps at WC and +18.6 ps at BC, at 7,415 cells and 880 um^2 with 47.7%
utilization, in 31.8 minutes.

``ctrl`` passes as well, with the sharing and the single root start of a job and
of its second pass (commit 8e23fbe, ``make pnr-ctrl PNR_CORES=2``). The hook set
37 ps from ``u_evtq.evt_o[139]`` (clock at 82.7 ps at BC and 134.1 ps at WC), the
hold repair put 2,442 buffers on 1,038 end points, and detailed routing left 1,797,
140, 76, 2, 2 and then no violations in 26 minutes at a peak of 3.3 GB. All 11,558
nets are routed with no router DRC violation, setup slack is +957.8 ps at WC and
+1,368.4 ps at BC, hold slack +66.0 ps at WC and +14.3 ps at BC, at 11,211 cells
and 1,184 um^2 with 57.3% utilization, in 41.1 minutes. ``psum``, ``chbuf`` and
``llrslice`` have not been laid out on the adaptive-list RTL (a ``psum`` run was
stopped in its first detailed-routing pass to give a CI run the machine).

We cut by bits rather than by function because that halves the ports along with
the cells. A slice has 1,685 ports at N_MAX = 64, against 3,317 for the whole
memory. Between a storage block and a read block would run all 4,032 stored
bits. With the word select kept beside the storage, the operand side would still
take the words of every block and every kind of read, the channel words and the
forwarded PE results, which is over 5,000 ports for a few thousand cells.

Every register is kept and split by bit, and none of them has a reset, as
before. The engine benches give the same results and cycle counts as before the
split, and a lockstep simulation of the old and new memory found no difference
(Hunedoara-SCL Verification, Checks outside the make targets).

All layouts use the one flow configuration and the one SDC at 333 MHz, with the
slow corner (WC) and the fast corner (BC) timed together. A build passes when
every net is routed, the router reports no DRC violation, and neither corner has
negative setup or hold slack. ``scripts/pnr_report.py`` prints these figures with
the cell count, area, utilization and flow run time, one line each, and fails on
a missing report or a line it cannot read.

The timing repair of the flow is allowed as many buffers as it needs. The SDC
gives every input a 20 ps minimum delay, which is right against an ideal clock.
Once the tree is built, though, our capture flops sit a whole insertion delay
behind the clock port, while the 20 ps still treats the neighbour's launching
flop as if it had none. A unit laid out alone then needs hold buffers on nearly
every input (``hnd_ratercv`` needed about 22,000 of them). So after clock tree
synthesis, just before its hold repair, the layout raises the minimum input
delay to the smallest flop clock-to-Q at the fast corner, counted from the clock
pin of the unit's earliest flop (``set_input_delay -reference_pin``, in
``syn/pnr_cts.tcl``). A neighbour on the same tree launches no earlier than
that, and each corner adds the clock arrival that it computes at that pin. The
flow writes the setting into the SDC that the later steps read, and the hook
also writes the measured values and the earliest flop clock of each corner to
``4_input_hold.rpt``. The output minimum delays stay as the SDC sets them. The
maximum input delays keep their values, but OpenSTA applies the reference pin
to them as well, so after clock tree synthesis they also count from that pin,
which is stricter than before. Note that all this holds at the top only while no
neighbour's flop sees a shorter insertion delay than the unit's own smallest.

The layouts in the table below were made with the earlier form of this hook,
which raised the minimum input delay by one fixed value, the earliest insertion
delay plus the clock-to-Q (224.7 + 37.4 ps for the first ``hnd_ingest``
layout). The timer reports both as the earliest over the two corners, so both
were fast-corner values, and the slow corner used them as well. In
``make pnr-sclresult`` this gave 107.9 + 37.1 ps, while at WC the unit's flops
see their clock 176 to 203 ps after the port and their clock-to-Q is about
91 ps. The modelled neighbour therefore launched more than 100 ps too early at
WC, and after clock tree synthesis 1,745 of the unit's 2,167 timing end points
failed hold, worst at -73.3 ps at WC against -19.0 ps at BC. The repair put in
7,697 hold buffers for 1,746 input ports. On the same clock tree, loaded in
OpenROAD, the reference pin takes the worst WC hold slack to -5.1 ps (106 end
points below zero instead of 1,742), and the hold deficit to the 20 ps margin,
summed over all end points, falls from 129,000 ps to 47,000 ps.

What remains is at BC, and it comes from the SDC's clock uncertainty of 50 ps,
which applies to hold as well, and from the spread of the tree. A
register-to-register path gets part of it back as clock reconvergence
pessimism (8.9 ps on the worst one), but a port shares no clock path with its
capture flop. For example, ``final_i[1147]`` of ``hnd_scl_result`` reaches its
flop at 171.3 ps at BC (reference clock 107.9 ps, clock-to-Q 37.1 ps, input
buffer and AO21 26.3 ps), and the flop needs it no earlier than 190.2 ps (its
clock at 127.8 ps, 50 ps of uncertainty and 12.4 ps of hold time), which is
-18.9 ps of slack before the 20 ps margin. In ``make pnr-sclresult`` at 40%
utilization with the reference pin, the worst hold slack after clock tree
synthesis was -19.0 ps, and the repair still put in 6,753 buffers (7,697 with
the fixed delay), because BC buffers are short and nearly every input needs a
few of them. Hold is repaired to a 20 ps margin rather than to zero,
because the last repair runs after global routing and the routed clock nets
still add a few picoseconds of skew. The ``hnd_ingest`` build repairs to 60 ps,
because the write data into its macros lost at least 37.5 ps of hold slack in
detailed routing and ended at -17.5 ps at BC with the 20 ps margin. Each build starts from an empty folder
under ``build/pnr``, so a rerun never reports the results of an earlier
configuration.

The table gives the layouts of ``make pnr`` that pass every check, with the
20 ps hold margin (60 ps for ``ingest``). The engine units are laid out at
N_MAX = 128. An earlier ``hnd_csr`` run without the margin ended at -3.1 ps of
hold slack at BC, on register-to-register paths of the table bank. The builds
that do not pass are described under Layout runs.

The apply stage of ``hnd_crc`` came to 40,127 cells as one build, so its payload
rows (the payload of each path slot in natural bit order, with their write
decode) now sit in ``hnd_crc_payload``, beside the rest of the stage. Every
register and reset is unchanged, and every run of ``unit/crc``,
``unit/engine``, ``unit/engine_fast``, ``unit/engine_no_et`` and
``top/one_engine`` prints the same lines as before the split, apart from
Verilator's own run-time lines. After synthesis
``crcapply`` has 13,164 cells and ``crcpayload`` 28,793
(``make pnr-synth-crcapply`` and ``make pnr-synth-crcpayload``). ``crcapply`` passes
``make pnr`` (table above), and ``crcpayload`` has not been laid out yet.

The register block went the same way. With the 20 stop tables, their gate
thresholds and the engines' read port inside it, ``hnd_csr`` grew past what one
build may take (see Layout runs). So the metric-stop file now sits in
``hnd_csr_mstop`` beside ``hnd_csr`` (see Units), and each has a build of its
own (``csr`` and ``csrmstop``). The file's answer to a register access is
registered on its side, so the read mux over its 4,080 flop bits is timed inside
``csrmstop``, and ``csr`` sees only flop outputs at that port. Every register,
reset value and access rule is unchanged, reads still return the register as it
stands in the setup phase with no wait state, and every run of ``unit/csr`` and
``unit/csr_no_al`` prints the same lines as before the split, apart from
Verilator's own run-time lines. After synthesis ``csr`` has 23,149 cells and
``csrmstop`` 29,755 (``make pnr-synth-csr`` and ``make pnr-synth-csrmstop``).
Neither has been laid out yet.

The ``sclresult`` build takes 25% core utilization instead of 40%. Its 2,170
ports fill 2,170 of the 2,304 pin places at 40%, and the hold repair of its
inputs (see above) took the core from 43% to 66%. At 25% the die has 2,908 pin
places, but the wider clock tree left -39.7 ps of hold slack after clock tree
synthesis, and the repair put in 8,583 buffers (44% utilization after it). That
run of ``make pnr-sclresult`` passed global routing with no overflow, 20,603
cells, +1,137.1 ps of setup slack and +21.2 ps of hold slack (worst of both
corners). It was stopped at
90% of the first detailed-routing pass (2,200 violations, 4.9 GB), because the
machine's free memory had fallen below 3 GB, so it has no final report.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Area (um^2)
     - Utilization
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - Router DRC
     - Routed
     - Run time
   * - ``csr`` (release 1.0 RTL)
     - 44,716
     - 4,828
     - 57.9%
     - +1,075.2 / +1,744.8
     - +79.5 / +12.1
     - 0
     - all nets
     - 53 min
   * - ``result`` (release 1.0 RTL)
     - 15,918
     - 1,666
     - 60.5%
     - +794.8 / +1,373.5
     - +99.4 / +17.4
     - 0
     - all nets
     - 25 min
   * - ``ctrl`` (``hnd_scl_ctrl`` at N_MAX = 128)
     - 6,055 after synthesis
     -
     -
     - +943.1 / +1,322.6
     - +35.6 / +15.6
     - 0
     - all nets
     - 96 min
   * - ``rank`` (``hnd_scl_rank``)
     - 13,314
     - 1,373
     - 41.8%
     - +49.3 / +1,281.6
     - +51.1 / +18.0
     - 0
     - all nets
     - 77 min
   * - ``pe`` (``hnd_scl_pe``)
     - 16,551
     - 1,675
     - 41.5%
     - +889.6 / +1,362.8
     - +110.9 / +45.5
     - 0
     - all nets
     - 27 min
   * - ``crcpos`` (``hnd_crc_pos``)
     - 15,448
     - 1,769
     - 41.4%
     - +1,083.9 / +1,774.5
     - +50.2 / +18.5
     - 0
     - all nets
     - 131 min
   * - ``list`` (``hnd_scl_list``)
     - 23,784
     - 2,805
     - 44.1%
     - +624.4 / +1,403.0
     - +45.8 / +16.9
     - 0
     - all nets
     - 78 min
   * - ``crcfinal`` (``hnd_crc_final``)
     - 19,150
     - 2,289
     - 44.4%
     - +1,461.0 / +1,614.4
     - +40.0 / +18.2
     - 0
     - all nets
     - 80 min
   * - ``ingest`` (``hnd_ingest``)
     - 12,570
     - 21,328
     - 41.1%
     - +1,583.3 / +1,863.9
     - +108.4 / +21.1
     - 0
     - all nets
     - 33 min
   * - ``crcfetch`` (``hnd_crc_fetch``)
     - 16,983
     - 1,983
     - 51.7%
     - +1,023.2 / +1,512.3
     - +46.1 / +17.2
     - 0
     - all nets
     - 54 min
   * - ``mstop`` (``hnd_scl_mstop``), release 1.2
     - 3,648
     - 392
     - 52.5%
     - +1,106.0 / +1,573.2
     - +65.4 / +17.5
     - 0
     - all nets
     - 15 min
   * - ``crcapply`` (``hnd_crc_apply``), release 1.2
     - 14,495
     - 1,610
     - 42.3%
     - +943.9 / +1,705.4
     - +83.6 / +17.9
     - 0
     - all nets
     - 77 min
   * - ``nodecap`` (``hnd_scl_nodecap``)
     - 4,828
     - 547
     - 49.4%
     - +962.0 / +1,696.7
     - +34.8 / +18.7
     - 0
     - all nets
     - 14 min
   * - ``nodeseq`` (``hnd_scl_nodeseq``)
     - 1,608
     - 161
     - 48.9%
     - +1,911.6 / +2,149.5
     - +22.6 / +16.9
     - 0
     - all nets
     - 7 min
   * - ``pathmem`` (``hnd_pathmem``)
     - 2,933
     - 311
     - 40.9%
     - +1,165.6 / +1,499.0
     - +36.0 / +16.8
     - 0
     - all nets
     - 15 min
   * - ``fork`` (``hnd_scl_fork``)
     - 29,123
     - 3,004
     - 43.3%
     - +504.1 / +1,294.2
     - +46.6 / +18.1
     - 0
     - all nets
     - 109 min
   * - ``psum`` (``hnd_scl_psum``)
     - 19,811
     - 2,244
     - 40.6%
     - +1,524.9 / +1,943.4
     - +43.1 / +18.4
     - 0
     - all nets
     - 73 min

Layout runs
~~~~~~~~~~~

The layouts ran on a shared machine, with three cores a build by default
(``PNR_CORES``). The release 1.0 layouts ran on four, and the engine-unit builds
``rank``, ``pe``, ``crcpos``, ``list`` and ``crcfinal`` on two, with at most three
layouts at a time. The second ``sched`` layout and the engine units are the first
runs with the raised minimum input delay, all on the release 1.1 RTL. The table
gives what each passing run took on the way. The input delay is the value that the
hook set, as insertion delay plus clock-to-Q, and the violations are those left
after each detailed-routing pass.

.. list-table::
   :header-rows: 1
   :widths: 11 17 17 15 26 14

   * - Build
     - Input delay (ps)
     - Hold buffers (end points cleared)
     - Global routing use (M2)
     - Violations after each pass
     - Detailed routing, peak memory
   * - ``ctrl``
     - 119 (82.4 + 36.8)
     - 2,679 (1,021), 19.6% more area
     -
     -
     - 4.4 GB
   * - ``rank``
     - 115 (78.7 + 36.7)
     - 418 (211)
     -
     - 4,312, 735, 524, 20, 0
     - 60 min, 4.2 GB
   * - ``pe``
     - 20 (no flop)
     - none
     -
     -
     - 2.5 GB
   * - ``crcpos``
     - 127 (90.0 + 37.2)
     - 1,221 (827)
     - 20.3% (41.5%)
     - 10,898, 2,984, 2,777, 172, 0
     - 96 min, 5.1 GB
   * - ``list``
     - 154 (117.6 + 36.7)
     - 2,343 (790)
     - 25.0% (42.9%)
     - 6,947, 1,446, 1,051, 17, 0
     - 63 min, 7.1 GB
   * - ``crcfinal``
     - 126 (85.0 + 41.8)
     - 1,004 (644)
     -
     - 7,384, 1,375, 1,034, 52, 12, 4, 4, 0
     - 68 min, 7.8 GB
   * - ``ingest``
     - as above
     - 4,295 after clock tree synthesis, 382 after global routing
     -
     - 1,121, 70, 34, 3, 3, 0
     - 24 min, 12.3 GB
   * - ``crcfetch``
     - 152 (111.4 + 40.8)
     - 4,451 (1,845)
     - 17.1%
     - 3,444, 407, 385, 30, 4, 3, 3, 0
     - 42 min, 7.5 GB
   * - ``fork``
     - 161 (121.1 + 40.5)
     - 2,361 (955)
     - 26.4%
     - 11,199, 2,186, 1,947, 58, 5, 1, 1, 0
     - 92 min, 8.4 GB
   * - ``psum``
     - 163 (115.9 + 47.2)
     - 1,069 (763)
     - 20.3%
     - 6,555, 1,114, 857, 10, 1, 1, 0
     - 61 min, 6.3 GB
   * - ``crcapply``
     - 121 (82.9 + 37.7)
     - 617, then 1 after global routing
     -
     - 4,908, 1,238, 1,055, 11, 0
     - 60 min, 4.8 GB
   * - ``sched``
     - 178 (142.0 + 36.9)
     - 9,541 (3,444), then 5 after global routing
     -
     - 8,150, 1,122, 863, 29, 1, 1, 0
     - 110 min, 10.2 GB

Several of these runs needed more than one attempt, and each ran into something
of its own:

* ``rank``. The first run, on three cores, was stopped from outside at the start of
  its second detailed-routing pass (4,412 violations after the first), with +1.1 ps
  of setup slack at WC after global routing. In the run that passes, the repair
  after global routing brought 157 end points up from -106.0 ps to +2.2 ps. The
  worst was ``half_q``, fed from the ``llr_i`` input through about 2.4 ns of logic,
  and the routed layout's worst setup path runs from ``half_q`` through the merge to
  ``order_o``.
* ``crcpos``. The crossbars into and out of its 16-entry position queue are the
  densest wiring of the engine units laid out so far.
* ``crcfinal``. The first run stopped in pin placement. The unit has 3,168 ports,
  because it reads the payloads, syndromes and metrics of all eight paths, and at
  40% utilization the die edge gives 3,016 places at the default spacing of two
  tracks (the perimeter would have to grow from 295.7 to 304.1 um). With pins one
  track apart there are 6,040 places. Inside the engine these ports are nets, so
  the setting only concerns the unit laid out alone. After global routing the
  worst setup slack at WC was +1,466.4 ps.
* ``list``. The worst setup path is the sorter's first-stage compare
  (``u_pmsort.beats_q``). An earlier run was stopped from outside 16 minutes into
  detailed routing, at 6.4 GB, to keep the layouts within the machine's memory.
* ``ingest``. The first layout still had the 20 ps floor and had 316 violations at
  80% of the second detailed-routing pass, at 11 GB, when it was stopped. The
  second run, with the raised input delay, routed every net with no router DRC
  violation in 41 minutes at 11.7 GB (919, 60, 41 and then no violations), but
  ended with negative hold slack at BC (-300.2 ps in all) on the write data of the
  macros, as described above. The worst path runs from ``wr_q[87]`` to ``wd_in[7]`` of
  ``gen_half[0].u_ram.gen_col[2].u_macro``, which must hold 50 ps past a clock edge
  that reaches the macro 4.1 ps after the launching flop, with the 50 ps clock
  uncertainty on top. The hold margin of 60 ps fixed it. An earlier start of the run
  that passes was stopped from outside as it began detailed routing. The die is
  sized by the macros (230 um square), which is why so few cells need that much
  memory.
* ``fork``. Its detailed routing was held back for up to 7 minutes after global
  routing, to keep the layouts within the machine's memory.

The small units ``mstop``, ``nodecap``, ``nodeseq`` and ``pathmem`` (3,791, 3,352,
1,140 and 2,684 cells after synthesis) peaked at 2.0, 5.2, 1.3 and 1.8 GB.

The builds that do not pass went as follows.

* ``sched`` (passes on its third run). The first layout, on the release 1.0 RTL with the 20 ps floor, was
  placed at 26,201 cells and 41.2%
  utilization. Clock tree synthesis then inserted 23,039 hold buffers (49% more
  cell area), mostly for walk registers loaded straight from the ``bank_i`` input,
  and the run was ended from outside about 35 minutes into the detailed placement
  that follows. The second layout (placed at 27,099 cells and 41% utilization) got 179 ps from the hook (142.7 + 37.0 ps). The hold
  repair still found 3,496 end points below the 20 ps margin, the worst at
  -105.5 ps, again walk registers (``u_walk.map_q`` and ``u_walk.carrier_o``) fed
  from the input ports, and it inserted 9,586 hold buffers (19.8% more cell area,
  37,096 cells at 51% utilization). For example, the input path to
  ``u_walk.map_q[31]`` must arrive 242.6 ps after the edge at BC: the clock at that
  flop (182.7 ps, 40 ps after the earliest flop), the 50 ps clock uncertainty and
  the 9.9 ps hold time, to which the repair adds its 20 ps margin. At WC it is
  341.5 ps (270.0, 50 and 21.6 ps). The 179 ps input delay plus about 33 ps of
  logic at BC falls short at both corners, so the repair put five hold buffers on
  the path, which now has +42.2 ps at BC and +65.3 ps at WC. Global routing
  finished with no overflow, using 17.5% of the routing resources (37.9% on M2),
  with +1,371.4 ps of setup slack at WC. Detailed routing was stopped from outside
  after its first pass (7,372 violations), 68 minutes in, at 8.9 GB. The third run,
  on the release 1.1 RTL with four cores and the same hook (178 ps), ran to the end
  of the flow and passes every check of ``make pnr``: 37,031 nets routed with no
  router DRC violation, setup slack +1,397.0 ps at WC and +1,587.5 ps at BC, hold
  slack +69.4 ps at WC and +6.5 ps at BC, 37,279 cells and 4,242 um^2 at 51.1%
  utilization, in 150 minutes with a peak of 10.2 GB in detailed routing.
* ``ratercv``. On the release 1.0 RTL with the 20 ps floor, the run at the
  configured 40% core utilization stopped in clock tree synthesis, where detailed
  placement could not fit the hold buffers that the input ports needed (see
  above). A run at 25% (``make pnr PNR_BUILDS=ratercv CORE_UTILIZATION=25``) got
  through clock tree synthesis and stopped in global routing with congestion, which
  was not analyzed. We took the deinterleaver's read of the whole combine buffer in
  every lane as the likely cause and split the buffer into 16 banks (see Memories).
  With the banks and the raised input delay (222 ps) the unit gets through clock
  tree synthesis at 40% with 12,355 hold buffers, the worst hold before repair
  being -133 ps on the input register of the store read data. It comes to
  5,932 um^2 at 49% utilization there, with +1,114.8 ps of setup slack at WC.
  Global routing then finishes with no overflow on any layer, using 21.0% of the
  routing resources (42.8% on M2). Detailed routing was stopped before it finished,
  so the unit has no routed nets, router DRC or final slack, and it had no further
  run. The earlier RTL was not laid out again
  with the new input delay, so which of the two changes let the unit route is not
  known. The run was made on the RTL just before the lane offset of the
  deinterleaver moved into its own statement, which keeps the logic. In the
  synthesis step the unit went from 45,217 cells and 5,854 um^2 with the earlier
  deinterleaver to 34,316 cells and 4,890 um^2 (5,681 flops) on the RTL of that
  time. A later run on the release 1.2 RTL (commit 269ee7a, ``make pnr
  PNR_BUILDS=ratercv PNR_CORES=3``) set the input hold delay from ``y_q[2164]``
  (clock at 188.6 ps at BC and 282.5 ps at WC, clock-to-Q 37.2 ps), inserted 12,048
  hold buffers after clock tree synthesis (5,902 um^2 at 49% utilization), and global
  routing again finished with no overflow (20.2% of the resources, 40.3% on M2) and no
  setup violation. Detailed routing left 15,836 violations after its first pass, which
  took 44 minutes at a peak of 12.0 GB, and the run was stopped from outside in the
  second pass, three hours in, to free the memory for a CI run. So the unit has still
  had no full attempt, and the violations after the first pass are the figure to
  compare the next run against. The next run (commit 33e74ab, ``make pnr
  PNR_BUILDS=ratercv PNR_CORES=4``) took a 30% core, to see whether the density was
  the cause. It set the input hold delay from ``y_q[158]`` (clock at 175.7 ps at BC
  and 264.3 ps at WC), put 11,246 hold buffers on 5,218 end points (36% utilization
  after them), and global routing used 16.0% of the resources (27.9% on M2) with no
  overflow and no setup violation. Detailed routing still left 15,815 violations
  after its first pass (40 minutes, 12.5 GB), as many as at 40%. Most are on M2
  (8,085 end-of-line keep-out, 1,743 recheck, 1,324 end-of-line and 1,106 shorts),
  so they come from pin access and not from the routing density. The second pass
  had come down to 6,127 at 80% when the kernel's out-of-memory killer ended the
  router (13.1 GB) during a test run, so this run is not a full attempt either.
  The next step is a per-pass violation report of the router, to find which cells
  or pins the M2 violations sit on.
* ``code``. On the release 1.0 RTL the unit stopped in global routing with
  congestion at 40% and at 25%. Its scan then set the info mask through eight
  512-way decoders of the scanned positions, and read the entry being built back
  through a second 512-bit mux. We now wire every mask bit to the one reliability
  ROM word and lane that can mark it, so a mark is an AND of a one-hot word pointer
  and the lane's select, and each cache entry is updated on its own enable. The
  descriptors and the miss cycles are unchanged (``unit/code``). At 40% the unit now
  gets through global routing with no overflow, using 14.6% of the routing
  resources (34.3% of M2 and 28.8% of M3), at 38,873 cells, 4,779 um^2 and 46.5%
  utilization. The hook set 213 ps, and after global routing the worst setup slack
  at WC was +934.6 ps and the worst hold slack +20.1 ps. Detailed routing was
  stopped before it finished, and the unit had no further run. In the synthesis step the new mask write gave 31,112 cells and 4,127 um^2
  on the RTL of that time, against 31,845 cells and 4,606 um^2 before.
* ``llrmem``, the whole memory before the bit split. The hook set 232 ps
  (185.1 + 47.3 ps), and 10,109 hold buffers cleared 4,909 end points behind its
  1,712 input ports, which took the unit to 48% utilization. Global routing used
  28.2% of the routing resources with no overflow, with +1,286.9 ps of setup slack at WC after it. Detailed routing was
  stopped from outside after 35 minutes, at 60% of its first pass with 6,923
  violations and 10.6 GB, because the rest of the memory was needed for the other
  layouts and the test run.
* ``chbuf`` was stopped from outside at the start of its second detailed-routing
  pass (7,114 violations after the first, 7.1 GB). A later run, beside the
  ``sched`` layout, was stopped at 70% of its first detailed-routing pass (2,962
  violations, 5.7 GB) to make room in the memory for a full test run, so it is not
  a full attempt either.
* ``sclresult`` (passes on its third run). The first run needed 7,697 hold buffers
  for its 1,746 input ports (68% utilization after the repair) and was stopped from
  outside in its fourth detailed-routing pass, with 3,838, 425 and 268 violations
  after the first three, for lack of time. The third run, at 25% on the release 1.2
  RTL of commit 33e74ab (``make pnr-sclresult PNR_CORES=2``), took its input delay
  from ``final_q[543]`` (37 ps, clock at 116.1 ps at BC and 188.3 ps at WC). The
  hold repair found 1,757 end points below the margin and put in 7,986 buffers.
  Detailed routing left 3,766, 465, 314, 6, 1, 1 and then no violations, in 83
  minutes at a peak of 5.6 GB, and the run passes every check of ``make pnr``:
  21,339 nets routed with no router DRC violation, setup slack +1,310.5 ps at WC
  and +1,805.5 ps at BC, hold slack +49.8 ps at WC and +12.7 ps at BC, 20,565 cells
  and 2,133 um^2 at 42.5% utilization, in 118.4 minutes. Since that commit the
  unit takes the nine margin flags of the final check instead of MARGIN_THRESH
  (the compare moved into ``hnd_scl``), which removes its compares and three input
  ports, and the new RTL has not been laid out.
* ``beta`` was stopped after global routing, for the machine's memory.
* ``csr`` on the release 1.2 RTL, with the metric-stop file still inside it, came to
  52,842 cells after synthesis (23,621 in release 1.1 in ``make synth``), past the
  40,000 that one build may take. Its one run (``make pnr``, build ``csr``) set the
  input hold delay from ``u_mstop.file_q[224]`` (clock at 210.8 ps at BC and
  311.0 ps at WC), inserted 16,949 hold buffers after clock tree synthesis, and was
  stopped from outside early in detailed routing, so it has no final report. The
  file has since moved to ``hnd_csr_mstop`` with a build of its own, and neither
  ``csr`` nor ``csrmstop`` has been laid out in that form.

Gate-level runs
~~~~~~~~~~~~~~~

``make gate`` runs the synthesized top with the PDK's cell models and our own
model of the fakeram macro (one port, no write mask, read data one cycle after
the address). Every run uses the netlist of the one-engine top with
N_MAX = 128, which the flow synthesizes into ``build/gate/reduced``. The reset
logic does not depend on N_MAX, and AL1 codes (N = 128) decode exactly as in the
default build. At AL2 and above this build stops the mother code at N = 128 and
repeats it to fill E, where the default build would take N = 256 or 512, so the
cases of this build are written with ``gen_top_cases --build reduced``, whose model
and transmitter stop at N = 128 as well.

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - Target
     - Simulator
     - Check
   * - ``make gate-reset``
     - Icarus
     - Clock, reset and every flop start unknown. The six control outputs
       (``s_axis_tready_o``, ``apb_pready_o``, ``m_axi_awvalid_o``,
       ``m_axi_wvalid_o``, ``m_axi_bready_o``, ``irq_o``) must be 0 in reset and in
       the first cycle after it, then hold the idle values of the interface
       specification (TREADY and PREADY 1, the rest 0) for 64 cycles.
   * - ``make gate-regs``
     - Icarus
     - Reset values of ID, BUILD (0x771 in this build), CTRL, TABLE_COUNT, STATUS,
       IRQ_ENABLE, SLOT_COUNT, DESC_BASE_LO and STAT_BASE_LO, then ten registers
       written and read back. STAT_BASE_LO takes all ones and two alternating
       patterns, so every read data bit is seen at 1 and at 0. Every access must
       complete without wait states or PSLVERR, and the six control outputs must
       hold their idle values.
   * - ``make gate-top``
     - Verilator and Icarus
     - The top-level testbench runs each case of ``GATE_CASES`` (the four cases
       below) on the RTL and records the inputs and outputs of ``hnd_top``
       at every falling edge. The netlist replays those inputs in Icarus from
       unknown state, and its outputs are sampled just before each rising edge. A
       control output must never be X, and address, write data or read data must not
       be X while valid. Every output must also equal that of the RTL run in every
       cycle, address and data only while valid, so a difference that the testbench
       does not sample (``irq_o`` between two reads of IRQ_PENDING, for example)
       fails as well. The testbench then runs the case once more against a player
       that puts out the netlist's outputs and fails on any input that differs from
       the recording, so the testbench's own checks against the reference model
       judge the netlist.

The cases of ``make gate-top`` are in ``dv/tests/cases/reduced``. All of them run
with early termination on and the reset metric-stop tables.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Case
     - Stimulus
   * - ``top_gate.txt``
     - Reset values and register read-back, then one slot of two AL1 decodes (one
       DCI with A = 40 and one noise candidate).
   * - ``top_gate_levels.txt``
     - One slot with a DCI at each level from AL1 to AL16 (A = 24, 40, 60, 40 and
       100), so E runs from 108 to 1,728 on the N = 128 mother code, and an AL16
       entry of three sizes over noise.
   * - ``top_gate_pending.txt``
     - Two carriers with eight AL2 entries. AWREADY is held low from the first
       strobe on, and the next strobe comes 1,200 cycles later, so it finds the
       first slot's jobs pending and they are dropped (outcome 3, OVERRUN). The
       second slot is then decoded in full.
   * - ``top_gate_ring.txt``
     - A status ring of four records and a descriptor ring of two. A slot of seven
       AL2 entries with four DCIs loses three records and two descriptors at the
       full rings (ERR_STAT_OVF and ERR_DESC_OVF), and the next slot of three
       entries fits once the testbench has read the rings.

A failed case does not stop the others, and every case keeps its traces and logs in
``build/gate/cases/<case>``. One case can be run alone, for example
``make gate-top GATE_CASES=dv/tests/cases/reduced/top_gate_ring.txt``.

The two Icarus benches share the netlist instance, clock and reset through
``dv/gate/tb_gate_dut.svh``. Clock and reset start unknown, reset is asserted
before the first clock edge and released between edges. The register testbench
then drives APB, while the reset testbench only watches the control outputs.

A target fails on a missing netlist, cell model or case file, a simulator error,
a run past ``GATE_TIMEOUT`` seconds, or a failed check. Another netlist can be
given through ``GATE_NETLIST`` (reset and register benches) or
``GATE_TOP_NETLIST`` (top-level cases). For
the full default build from ``make synth``, the defines and parameters of the
reduced build must be cleared and a case of the default build named, for
example::

  make gate-top GATE_TOP_NETLIST=build/synth/results/asap7/hnd/default/1_2_yosys.v \
    GATE_TOP_DEFINES= GATE_TOP_PARAMS= GATE_CASES=dv/tests/cases/top_carriers.txt

On the release 1.2 RTL (commit 32ffa39) the reduced netlist has 586,507 cells
(53,234 flops, 15,197 of them with an asynchronous reset, and six macros) and 91,801
um2 of cell area. Its synthesis took 71 minutes with a peak of 2.1 GB on a loaded
machine (release 1.1 gave 561,319 cells in 28 minutes, release 1.0 546,728 cells in
41 minutes and 4.6 GB). ``make gate-reset`` took 5.4 minutes. In ``make gate-top``
the three builds take about 12 minutes together (6.5 for the RTL testbench, 3 for
the netlist in Icarus and 2.5 for the player), and each case then adds its netlist
replay, which loads the netlist in about two minutes and runs about 130 cycles a
minute at 2.3 GB. The RTL run of a case takes a second or two. The replay of
``top_gate.txt`` (924 cycles) took 8.4 minutes. Verilator 5.052 had not finished
building the flat netlist of release 1.0 with the top-level testbench after 66
minutes (33 minutes of processor time on two shared cores) at 5.5 GB. On a
24,146-cell netlist of the reduced scheduler it took 46 s and 630 MB to verilate,
which puts the reduced top at roughly 14 GB if it grows in proportion, so ``make
gate-top`` runs the netlist in Icarus and lets Verilator run only the testbench. The
flow keeps the units and the engine's units as modules of their own in this netlist
(``GATE_KEEP`` in ``dv/gate/gate.mk``), so its synthesis log counts the cells of
each.

Icarus 13 cannot read ``hnd_pkg``, because it holds an unpacked array parameter
(the reset entries of the metric-stop tables). The Icarus benches therefore take
the port widths of ``hnd_top`` from ``dv/gate/tb_gate_pkg.sv``, and their build
fails when Icarus reports a port whose width differs from the netlist's.

All three targets passed on the reduced netlist of commit 5b847b9. In ``make gate-top``
the netlist replayed 924 cycles with no output differing from the RTL run, and the
top-level testbench passed 64 checks on its outputs.
Outside the compared fields only the write data while WVALID is low differed,
which the RTL run starts from random values and the replay puts out as 0 where the
netlist has X. The register bench now expects the ID of release 1.2 (0x484E0102).

On the netlist of commit 32ffa39 ``make gate-reset`` and ``make gate-top`` fail,
because WVALID goes X in the second cycle after reset and stays X. The cause is X
pessimism in the simulation, not a fault of the logic. The count of the result
writer's W record FIFO (``u_wrec_fifo`` in ``hnd_result``) is updated through a term
of the form ``wlast | !wlast`` in the synthesized gates, and WLAST comes from the
``is_desc`` bit of the FIFO head, which has no reset. The gates give 1 for either
value of that bit, but Icarus gives X, so the count and WVALID become X. The release
1.1 netlist passed the same runs. Every case of ``make gate-top`` starts with this
reset, and the RTL runs of all four cases pass. The replay of ``top_gate.txt`` puts
out X on WVALID in 917 of its 924 cycles, and the read data of STAT_WR_IDX and
IRQ_PENDING is X from cycle 604 on. The replay of ``top_gate_levels.txt`` (2,968
cycles, 18.2 minutes) has a control output at X in 2,961 cycles, and AWVALID is high
in 2 cycles where the RTL run has it high in 17. The replays of
``top_gate_pending.txt`` (3,861 cycles) and ``top_gate_ring.txt`` (3,385 cycles)
have not been run on this netlist. A case whose replay fails does not reach the
player.

From commit cf18f52 on, ``hnd_fifo`` can reset the top bits of its entries
(``ResetW``), and ``u_wrec_fifo`` resets ``is_desc`` that way. The runs on that
netlist are given in the verification document (Hunedoara-SCL Verification,
Gate-level runs).

We checked that the runs can fail by planting faults. On the netlist and traces of
commit 445b8ec, which were not repeated on commit 5b847b9:

* one flipped bit in a descriptor beat or in a status-record beat failed the
  testbench, ``irq_o`` held low failed its interrupt check, and one flipped input
  bit failed the player;
* a stand-in for the netlist that plays back the RTL's outputs passes the replay,
  and fails it when ``irq_o`` is flipped for one cycle, which the testbench alone
  does not notice;
* a copy of the netlist with the sign bit of the first PE lane of path 0 stuck at 0
  failed the replay. It raised AWVALID and WVALID for a status record at cycle 496,
  where the RTL run wrote nothing, and 482 outputs differed in all. Without the
  comparison the same netlist failed at the player, because the testbench's answers
  to that write left the recording. This fault was planted by hand, because cell
  names repeat across the kept modules and ``scripts/plant_fault.py`` needs a name
  that is unique in the file.

On the netlist of release 1.0, a netlist with a missing reset flop and one with
``irq_o`` forced to X both failed ``make gate-reset``. Copies of that netlist with one
fault each, planted by cell name with ``scripts/plant_fault.py``, all failed ``make
gate-regs``: the reset value of ``et_enable_q`` or of ``irq_en_q[3]`` inverted,
read-data bit 0 or bit 7 stuck at 0, and the write enable of IRQ_ENABLE stuck
inactive. The first, third and fourth of these were run before the bench gained its
read-data patterns. None of them was repeated on the netlist of release 1.1.

What the gate-level runs cover and leave out is listed in the verification document
(Hunedoara-SCL Verification, Gate-level runs).

Synthesis
---------

``make synth`` runs the synthesis step of the stock OpenROAD flow on the ASAP7
platform for each build in ``SYNTH_BUILDS`` (the default build unless set), one
at a time, because a full-size run needs over 10 GB. Every build uses the one
flow configuration in ``syn/config.mk`` and the one SDC in ``syn/hnd_top.sdc``.
The CCE store is mapped to ``fakeram7_2048x39`` through ``hnd_ram_1p``, and the
engine memories are flops. The units named in the report (``hnd_ingest``,
``hnd_sched``, ``hnd_code``, ``hnd_ratercv``, ``hnd_scl`` with its
``hnd_pmsort``, ``hnd_pathmem`` and ``hnd_crc``, ``hnd_result`` and ``hnd_csr``)
keep their hierarchy, so their cells and area can be counted, and everything
below them is flattened as usual.

The no-early-termination and plain builds have not been synthesized. The
one-engine build has been synthesized only at N_MAX = 128, as the reduced
netlist of the gate-level runs (Gate-level runs).

The netlist is then timed with OpenSTA at the slow corner (WC) against the SDC.
Before placement the synchronized reset is one unbuffered net to every flop, so
the recovery and removal checks are turned off and only data pins are timed.
``scripts/synth_report.py`` prints the cells and area of each unit, the flop and
macro counts, the worst and total negative slack and the ten worst end points.
Flow output goes to ``build/synth``.

Full default build
~~~~~~~~~~~~~~~~~~

One run of ``make synth`` took 8,374 s (2 h 20 min) on a shared machine, with a peak
of 8.7 GB in Yosys. The netlist has 1,537,587 cells (153,301 flops and six macros)
and 210,292 um^2, and it meets 3.0 ns at WC with no failing end point. The worst
slack is +1,043.6 ps, the total negative slack is 0, and the ten worst end points
are all first-stage compares of the path-metric sorter (``u_pmsort.beats_q``,
+1,044 to +1,067 ps).

.. list-table::
   :header-rows: 1
   :widths: 52 26 22

   * - Unit (default build, WC)
     - Cells
     - Area (um^2)
   * - ``hnd_scl``, each of two, without the three parts below
     - 585,017 and 585,927
     - 71,734 and 71,815
   * - ``hnd_crc``, each of two
     - 76,311 and 76,290
     - 9,174 and 9,182
   * - ``hnd_pmsort``, each of two
     - 10,228
     - 1,273
   * - ``hnd_pathmem``, each of two
     - 3,468
     - 388
   * - ``hnd_sched``
     - 73,532
     - 9,472
   * - ``hnd_ratercv``
     - 45,477
     - 5,923
   * - ``hnd_code``
     - 32,561
     - 4,634
   * - ``hnd_csr``
     - 23,621
     - 3,351
   * - ``hnd_result``
     - 8,529
     - 1,125
   * - ``hnd_ingest`` with its six fakeram7_2048x39 macros
     - 2,892
     - 20,557
   * - ``hnd_top`` in all
     - 1,537,587
     - 210,292

The run was made on the RTL of release 1.0 and has not been repeated since the
PBCH decode was added. It also predates the changes that typed the engine's
node-class signals, gave the clipping and register-map functions a single return and
moved the walk position and operand addressing of the engine controller into
``hnd_scl_walk``. Those changes keep the logic (Hunedoara-SCL Verification, Checks
outside the make targets), and every bench still matches the model bit for bit with
unchanged cycle counts, but the netlist was not made again. The run also predates the move of the node's ranking into
``hnd_scl_rank``, which was synthesized only in the engine build below, and the
banked combine buffer of ``hnd_ratercv`` and the new mask write of ``hnd_code``,
whose synthesis-step figures are given under Layout runs.

``make synth SYNTH_BUILDS=mstop`` synthesizes the metric-stop threshold of one engine
(``hnd_scl_mstop``) alone. It has 3,862 cells and 442.3 um^2 and meets 3.0 ns at WC by
+1,562.8 ps with the port budgets of the constraints (600 ps on every input). Its
worst path is the step of the walked node into the entry register of a deferred
Rate-0 pass, so every path through the level select has more slack than that.
That run was made on release 1.1, in which each engine took all 960 table bits from
the register block and selected the 192 of its job's level. In release 1.2 the
engine receives only its job's 192 bits through the register file's read port, and
the unit has 226 input ports instead of about 1,000. Its layout on the release 1.2
RTL (``make pnr``, build ``mstop``, with the hold hook of the earliest flop)
passes with 774 hold buffers and 636, 44, 9 and then no violations after its
detailed-routing passes, at a peak of 1.8 GB. The unit was not synthesized alone
again.

Engine timing
~~~~~~~~~~~~~

The full build flattens each engine, so its report cannot tell which of the
engine's units a path crosses. ``make synth SYNTH_BUILDS=engine`` therefore
synthesizes ``hnd_scl`` alone at N_MAX = 128 (``SYNTH_ENGINE_NMAX``) with every
other parameter as shipped, keeps the hierarchy of each of its units, and times
it the same way. The cell names of a path then show the units it passes through
(``u_list``, ``gen_fast.u_node``, ``u_ctrl``, ``u_psum`` and so on).

The run met 3.0 ns at WC with no failing end point. The worst path of each
kind is listed below, with its slack before placement.

.. list-table::
   :header-rows: 1
   :widths: 64 18 18

   * - Path
     - Ends in
     - Slack
   * - Chained fork: the node's stage register sets the fork count, the
       controller raises ``list_chain``, and the list selects the child
       metrics for the sorter's first stage
     - ``hnd_pmsort``
     - +474 ps
   * - Last placement of a Rate-1 or SPC node: the list placement picks
       each slot's parent, the node applies the forked bit to the parent's
       decisions, and the partial sums fold them in
     - ``hnd_scl_psum``
     - +564 ps
   * - The same placement into the node's information bits in the CRC
       event queue
     - ``hnd_scl_ctrl``
     - +586 ps
   * - Into the list's own registers (candidate metrics of a chained fork)
     - ``hnd_scl_list``
     - +605 ps
   * - Into the pointer tables
     - ``hnd_pathmem``
     - +816 ps
   * - From an input port (``abort_i`` into the sorter)
     - ``hnd_pmsort``
     - +972 ps
   * - To an output port (the result beat)
     - port
     - +1,994 ps

All ten worst end points are sorter first-stage compares on the chained-fork
path, between +474 and +521 ps. No path runs from an input port to an output
port, so none of the engine's interfaces is combinational through it. The run
took 32 minutes and peaked at 3.3 GB. The netlist has 420,181 cells and 28,298
flops, and the node datapath alone takes 193,542 of the cells (22,044 of
50,653 um2).

The figures above are from the node as it was before its ranking moved into
``hnd_scl_rank``, when every path compared all 496 pairs of its 32 magnitudes.
The same build with ``hnd_scl_rank`` kept as its own module gives the figures
below. The per-path figure is one of the eight instances.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - ``make synth SYNTH_BUILDS=engine``, WC
     - All-pairs ranking
     - ``hnd_scl_rank``
   * - ``hnd_scl`` in all, cells
     - 420,181
     - 399,407
   * - Node datapath with its ranking, cells
     - 193,542
     - 170,305
   * - Node without its ranking, cells
     - not kept apart
     - 73,706
   * - Ranking of one path, cells
     - not kept apart
     - 11,486 to 12,159
   * - Worst setup slack
     - +474 ps
     - +382 ps
   * - Run time and peak memory
     - 32 min, 3.3 GB
     - 43 min, 1.7 GB

The run met 3.0 ns at WC with no failing end point. Its worst paths now start
in the second cycle of a ranking and run through the order into the node's
decisions (``beta_q``, where the SPC parity flips the bit at q_0), and all ten
worst end points are of that kind, between +382 and +394 ps. The eight instances are the same logic, and ABC maps them to slightly
different cell counts. The engine has 28,555 flops against 28,298 before, and
the lane masks of the eight instances (8 x 32) are most of the difference. The
run shared the machine with other work, which is why it took longer.

Note that ABC buffers a net of high fanout before placement as a chain of
``BUFx2`` cells, each driving ten pins. About 1.2 ns of the worst path is such a
chain on the node's stage register, and about 0.6 ns of the partial-sum path is
one on the parent select. The figures above include these chains as they are.
At N_MAX = 512 the partial sums and pointer tables grow while the node and list
logic stays the same, so the parent select drives four times as many loads in
the partial sums.

The node has since been changed on that worst path, and the engine build has
not been run again, so the figures above are those of the RTL before the change.
The parity of each path's hard decisions is now registered in the first cycle
of the ranking (eight flops per engine), because the node's LLRs and size are
held until the decisions load. The flip at q_0 is written as a compare of each
bit's index with q_0. In the second cycle the order then reaches each decision
through that compare and two gates, where it used to select the hard decision
at q_0 and meet the parity, which came through the stage decode with its buffer
chain and a 32-input tree. Every run of ``unit/engine``, ``unit/engine_fast``, ``unit/engine_no_et``
and the four top-level benches gives the same output as before line for line,
down to each decode's cycle count.

The first engine build with the adaptive list (commit 33e74ab) missed 3.0 ns by
217.2 ps, with 43 failing end points, every one a penalty sum of path slot 1
(``gen_cap[1].u_cap``, 435,600 cells and 29,377 flops in all). In a list of 2 the
capture of slots 0 and 1 takes 32 lanes, and the penalty sums added them as a chain
of 32 adders, as written in the loop. They are now a pairwise tree, five adders
deep. ``make synth SYNTH_BUILDS=nodecap`` times that capture alone at N_MAX = 512
(``CapLanes`` = 32). It went from -706.2 ps and 9,983 cells with the chain to
+1,122.3 ps and 5,457 cells with the tree. Every run of ``unit/engine_fast`` and
``unit/engine_no_et_no_al`` passes with the tree.

The engine build run again with the tree, the shared margin compare and the LLR
memory in two bit slices (commit 30a655c) meets 3.0 ns at WC with no failing end
point. Its worst slack is +386.6 ps, and all ten worst end points are fork costs
(``u_fork``, ``cost0_o`` and ``cost1_o``, up to +456.4 ps). The netlist has 429,353
cells and 29,377 flops, the two LLR slices 34,419 and 35,308 cells at N_MAX = 128.
The run took 45 minutes, with a peak of 1.7 GB, beside two layouts.

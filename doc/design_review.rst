Hunedoara-SCL Design Review
===========================

Before design work started, the architecture was worked through case by case:
operations that meet on the same state, full queues, errors and resets in
mid-operation, and a recount of every budget. Each fault below was shown with a
concrete failing case and is fixed in the architecture, or kept with its
reason. The interface specification (Hunedoara-SCL Interface) and the decoder
specification (Hunedoara-SCL Decoder) state the fixed behaviour.

The last column names the test or run that covers each case and says where a
case is covered only in part or not at all. Tests are named as the test runner
prints them. A testbench is named by its folder under ``dv`` (for example
``unit/sched``), and one run of it as bench and run name (``top:straddle`` is the
``straddle`` run of the default-build top-level testbench). Proofs are named by
their folder and task under ``formal`` (``formal/sched:small``), assertions by
their label, and other runs by their make target. The plain build
(``top/plain``) runs the functional cases of the first release, ``carriers`` to
``random3`` in the run list of ``top``, under the same run names and from case
files written for that build.

``make tables-check`` fails when a name in the last column does not exist, and
when a case names nothing and does not say that it is not covered.

Architecture review
-------------------

.. list-table::
   :header-rows: 1
   :widths: 5 33 10 30 22

   * - Case
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - R1
     - AL4 (E = 432, N = 512) pre-froze only the sub-block positions J(m) for
       m < 80, so positions 80 to 167 could carry information. Every AL4
       decode, and AL1 or AL2 puncturing with a low K, used a frozen set that
       differs from the standard's.
     - serious
     - Puncturing also freezes positions 0 to ceil(3N/4 - E/2) - 1 when E >=
       3N/4, or 0 to ceil(9N/16 - E/4) - 1 otherwise, which is one compare per
       scanned ROM entry.
     - ``unit/code`` (every DCI (K, E) and 2,029 cases at N = 32 and 64 against
       the frozen set built from py3gpp's tables), ``top:al_levels`` and
       ``top:rm_boundary``. Covered.
   * - R2
     - Early termination removed a path at a failed CRC bit and refilled the
       list from the survivors. Paths that reached the end had passed the
       unscrambled CRC bits by selection, so only the 16 RNTI-scrambled bits
       guarded against noise (some 5e-4 to 1e-3 false alarms per decode
       against a target of 1e-4). A lone survivor got margin 4095, and a
       correct path with one wrong CRC-bit sign was lost.
     - serious
     - CRC positions fork like payload bits. A failing path is only marked,
       its children inherit the mark, the sorter ignores marks, the decode
       ends when every path is marked, and the final check tests unmarked
       paths only.
     - ``unit/engine:et``, ``unit/crc:trace_et`` and ``unit/crc:trace_et_off``
       (marks never change the list, and the same traces with early
       termination off give the same matches). ``top:et_switch`` decodes with
       early termination on and off against the model, and ``top:et_pair``
       decodes the same slot both ways and requires the same descriptors from
       every job that the metric stop did not end. ``make figures`` counts
       the false alarms with early termination on (Hunedoara-SCL Decoder,
       Results on the RTL). Covered.
   * - R3
     - On noise-only decodes the unscrambled CRC bits come at 40% to 90% of the
       decode order (the first check after about 50% of the cycles for K = 36
       and about 58% for K = 164), and eight live paths rarely all fail
       together. The distributed CRC alone cannot bring the average to 40% of a
       full decode.
     - serious
     - The distributed-CRC stop stays and a metric stop is added. The decode
       ends when the best path's unnormalized metric passes a limit looked up
       by the code sixteenth of the node (MSTOP_TABLE) and scaled by the mean
       channel magnitude, with reset values tuned on the model so that the
       accuracy and false-alarm targets hold with the stop on.
     - ``make model`` and ``make figures`` (Hunedoara-SCL Decoder,
       Metric-stop tables, Results, and Results on the RTL). Partly covered,
       because the 40% target is missed.
   * - R4
     - The information bits of a Rate-1 node wait in the CRC queue while the
       engine forks at the next node. Applying the survivor map at once gives
       the queued bits to the wrong slots, so syndromes and results depend on
       queue timing.
     - serious
     - The engine sends one ordered stream of events (node bits and survivor
       maps) that ``hnd_crc`` applies strictly in order.
     - ``unit/crc:trace_et`` and ``unit/crc:trace_plain`` (model traces with
       random event gaps), ``unit/engine:crc_hold`` (hnd_crc's apply stage held
       until its queue fills), both bit-exact against the model. Covered.
   * - R5
     - A strobe aborts an engine that holds a finished result behind a stalled
       bus. The engine drops it, the job never retires, the status records
       stop and no later slot is decoded. A handoff in the abort cycle could
       instead retire one job twice.
     - serious
     - The engine-to-result handshake is the one cut point. An offered result
       is never withdrawn, a handoff in the abort cycle wins, and every other
       dispatched job retires once, as dropped, through the one retire path.
     - ``top:strobe_pending`` (strobe with AWREADY low and results pending),
       ``unit/sched`` (cut point with offered results), assertions
       ``jobs_retire_once`` and ``jobs_conservation``, scheduler proofs
       ``formal/sched:full`` (bounded, depth 20 at full size) and
       ``formal/sched:small`` (unbounded with 4 table entries and 4 jobs).
       Covered.
   * - R6
     - A second strobe comes shortly after a turn, while slot k's records
       still drain or while slot k+1 is walked. The entries of slot k+1 that
       were not walked got no status record.
     - serious
     - A strobe during a walk finishes it in drop mode, and a strobe before a
       slot's walk closes that slot. Both give a not-walked record to every
       remaining entry up to the slot's latched count.
     - ``top:close_strobes`` and ``top:stall_queue``, ``unit/sched`` (strobes
       in every phase), assertion ``sched_rec_count``, scheduler proofs
       ``formal/sched:full`` and ``formal/sched:small``. Covered.
   * - R7
     - A CCE of slot k+1 that starts right after the strobe and completes during
       the rate-recovery drain was written into slot k's half and overwrote
       slot k's copy.
     - serious
     - The ingest half is sealed in the strobe cycle. A beat in that cycle
       belongs to the ending slot, and TREADY is low from the next cycle until
       the swap.
     - ``unit/ingest``, ``top:straddle``, ownership proof ``formal/ingest``
       (unbounded). Covered.
   * - R8
     - A merged job kept the priority of the first entry that named it. A
       priority-0 entry sharing a CCE set and size with an earlier priority-3
       entry was dispatched late and dropped first under overrun.
     - serious
     - A job takes the lowest priority of all entries that name it, and the
       buckets are filled in a pass over the job table after the walk.
     - ``unit/sched``, ``top:same_set_prio``. Covered.
   * - R9
     - Swapping the banks at commit left software that writes the RNTIs and
       carrier records once, and the table every slot, without RNTIs or CCE
       counts every other slot. A commit or shadow write close to the turn
       also landed in either slot, depending on the drain.
     - serious
     - A committed turn copies the shadow into the active bank and keeps the
       shadow. The commit bit is sampled in the strobe cycle, and a write in
       that cycle belongs to the next commit.
     - ``unit/csr`` (commit and writes in the strobe cycle),
       ``top:commit_strobe`` (commit in the strobe cycle and a table-only
       rewrite each slot). Covered.
   * - R10
     - Saturation while combining repetitions cannot happen through the top
       level. With 6-bit inputs and at most four copies of a position (AL16,
       N = 512) the sum stays within 124.
     - serious (a required corner case is unreachable)
     - Saturation is tested in the rate-recovery testbench at N = 32 and 64.
     - ``unit/ratercv`` (saturation at N = 32 and 64 with E = 1728). Covered.
   * - R11
     - The full design is about 100,000 flops (about 47,000 per engine, mostly
       the LLR memory), far past what the layout flow can route, and one
       engine alone is over 40,000 cells.
     - serious (release gate)
     - N_MAX is a package constant. The standalone units are laid out at full
       size, the scheduler at a reduced table depth and job count and the
       engine at a reduced N_MAX, each set in one place, while the full build
       is synthesized and timed.
     - ``make synth`` and ``make pnr`` (Hunedoara-SCL Architecture, Layout
       plan, Layout runs and Synthesis). The engine is laid out module by
       module at N_MAX = 128, and not every layout build passes. Partly
       covered.
   * - R12
     - The soft bits are defined as descrambled per CCE, but NR scrambling
       restarts per candidate, and with interleaved or multi-symbol CORESETs a
       candidate's bits do not run CCE by CCE. One stored copy of a CCE can
       then be wrong for some of the candidates that cover it.
     - requirement level
     - No change, because the requirements define the input. The interface
       specification states the contract: the demodulator must deliver each
       candidate's LLRs descrambled and in CCE order, and software can give
       conflicting candidates separate store addresses.
     - Not covered. No test can show the contract at the ports, and the
       interface specification states it.
   * - R13
     - AL1 entries with A above 84 (K > E) passed validation, and code
       construction cannot place K information bits in E positions.
     - minor
     - K > E makes the entry invalid (reason k_above_e).
     - ``unit/sched`` (every invalid field including K > E), ``top:invalid``.
       Covered.
   * - R14
     - Counters latched at the turn missed the turn's own drops and late
       retires.
     - minor
     - The per-slot counters latch when the slot end is handed to the result
       writer.
     - ``unit/sched`` (statistics latched at the slot end), ``unit/csr``
       (counter registers), per-slot counter reads in every case of ``top``.
       Covered.
   * - R15
     - Serving engine 0 on a tie gave it the first two jobs while engine 1
       idled, and rate recovery was 4 cycles short for AL16 because it reads 7
       words per CCE.
     - minor
     - Rate recovery serves the engine with more free buffers first, and the
       budget is 7 x AL + N/16 + 30 cycles.
     - ``unit/ratercv`` (engine choice with the tie rule and the 7 x AL + N/16
       + 30 bound on every job), ``top:throughput`` (the slot of the default
       build within its budget, Hunedoara-SCL Architecture, Measured figures).
       ``top/plain:throughput`` misses its target with
       the plain engine and is a known failure. Covered.

Slot bookkeeping review
-----------------------

A second pass over the scheduler's slot bookkeeping, with the interface rules in
hand, found four more faults.

.. list-table::
   :header-rows: 1
   :widths: 5 33 10 30 22

   * - Case
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - S1
     - An entry selects two size positions with equal sizes (A0 = A1 = 40). Both
       requests name one job, but the entry kept one job index, so the first
       retire left the other position pending. The entry's record never left,
       and with it every later record and slot, so the block hung.
     - serious
     - Each size position keeps its own job index and pending bit, and a retire
       clears every pending bit that holds the retired job.
     - ``unit/sched``, ``top:equal_sizes``. Covered.
   * - S2
     - Slot k still has jobs and records to produce when turn k+1 copies a new
       table into the active bank. A job or record of slot k that reads the
       bank after that gets the next table's RNTIs or entry fields.
     - serious
     - The walk latches the four carrier records at its start and every job
       carries its RNTIs. Drop-mode and closed-slot records never read the
       bank and hold only slot, entry, outcome dropped and not_walked = 1, with
       every other field 0.
     - ``unit/sched`` (strobes during walks with changing tables),
       ``top:close_strobes`` and ``top:commit_strobe``. Covered.
   * - S3
     - Slot done was tied to the write response of a slot's last status record.
       A slot with an empty table has no record, and a last record dropped at a
       full ring gets no response, so the interrupt never came.
     - serious
     - Every slot ends with a slot end, also for count 0. Slot done is raised
       once per slot when the slot end is reached and every record of the
       slot has its response or was dropped. The counters latch for empty
       slots too.
     - ``top:empty_table`` and ``top:full_ring``, ``unit/result`` (slot end
       with no records). Covered.
   * - S4
     - The bus stalls while slot k's records drain, and several strobes pass.
       With no room to hold the closed slots, a slot closed by one strobe was
       lost at the next, and its entries got no records.
     - serious
     - A queue of up to four waiting slots holds them, each closed at the next
       strobe and given not-walked records when its turn comes. A turn that
       finds the queue full loses its own slot, counts it in ERR_SLOT_LOST and
       raises the overrun interrupt.
     - ``top:stall_queue``, ``unit/sched`` (long status stalls, waiting-slot
       queue and its overflow). Covered.

PBCH decode review
------------------

The PBCH decode was reviewed before its design work in the same way, with the
requirements and the whole architecture in hand. The review traced mixed
slots, strobes with PBCH jobs pending, the build options, resets and the
budgets without a fault, and found the three below.

.. list-table::
   :header-rows: 1
   :widths: 5 33 10 30 22

   * - Case
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - P1
     - A carrier monitors four DCI sizes (40, 44, 57 and 60). A PBCH entry had
       to select its size of 32 from the carrier's four, so software had to
       give up one DCI size for the whole slot to decode the PBCH.
     - serious
     - A PBCH entry takes A = 32 from a package constant, needs a zero
       SIZE_MASK and reports on size bit 0. The carrier's sizes serve PDCCH
       entries only.
     - ``top:pbch_four_sizes`` (four sizes and a PBCH entry on one carrier),
       ``top:pbch_invalid`` (nonzero SIZE_MASK and AL other than 8 give
       pbch_form), ``unit/sched`` (random PBCH entries against the bench's
       reference walk, well formed and not). Covered.
   * - P2
     - A PDCCH entry with A = 32 at AL8 and a PBCH entry over the same CCEs
       made two jobs with different keys, so one (CCE set, size) pair was
       decoded twice.
     - serious
     - The kind stays out of the merge key, and the job carries a DCI flag and
       a PBCH flag. Each path keeps one zero-start syndrome with eight RNTI
       hypotheses and a ninth PBCH hypothesis, each valid only when its kind
       names the job, and every entry's outcome counts only matches of its own
       kind.
     - ``top:pbch_shared`` and ``top/no_et:pbch_shared`` (one job, one decode,
       a PBCH, a 32-bit DCI and noise under both kinds, each entry's record
       checked), ``top:pbch_lost_desc`` (shared jobs of both kinds at a full
       descriptor ring, lost_desc of each entry against the lost descriptors
       of its own kind), ``unit/sched`` (merges across kinds, job flags,
       per-kind records), ``unit/crc:self_random_et`` and ``unit/crc:trace_pbch``
       (zero-start syndrome, the ninth hypothesis and its marks),
       ``unit/result`` (descriptor kind, per-kind retire outcome). Covered.
   * - P3
     - Following the architecture's example, a PBCH region placed after a
       48-CCE CORESET with a carrier CCE_COUNT of 48 fails the range check, so
       the PBCH is never decoded.
     - minor
     - The interface specification states that CCE_COUNT includes the
       reserved PBCH CCEs and that carrier regions do not overlap.
     - ``top:pbch_region_end`` (PBCH ending exactly at CCE_COUNT and at store
       address 256, one CCE past CCE_COUNT, and the 48-CCE count of the
       failing case). Covered.

Metric-stop table review
------------------------

The per-level metric-stop tables (Hunedoara-SCL Decoder, Metric-stop tables) were
worked through on the model before their RTL, with payload sizes and aggregation
levels that the fit never saw. The model runs use signal and noise seeds that are
neither the tuning nor the report seeds, eight RNTIs a decode, the fast build and
early termination on. Float errors are those of the floating-point CA-SCL (L = 8) on
the same received frames.

.. list-table::
   :header-rows: 1
   :widths: 5 33 10 30 22

   * - Case
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - M1
     - K = 56 with AL8 (E = 864, N = 512). At -8.0 dB the floating-point
       decoder loses 15 of 1,200 frames (1.25%) and the model without the stop
       51. With the AL8 table the model loses all 1,200, because every one of
       the 1,149 frames it decodes correctly is stopped, and with the single
       table of release 1.0 it loses 1,103. At -7.2 dB the counts are 0, 12,
       1,200 and 965. A correct decode needs a step-15 entry of 1,847 (median) to
       2,289, against 1,045 in the AL8 table, and most are stopped in steps 5
       and 6. The mean magnitude is 20 at both SNRs, so the scaling does not
       follow the SNR, and a table fitted at K = 164 is far too tight for a
       small K of the same level.
     - serious
     - A level's table must be fitted at the smallest K of that level. Only
       the AL2 table was (K = 36), so it alone stops at reset, and the tables
       of AL1, AL4, AL8 and AL16 reset to 4095 in every step. The same failure
       was then seen at K = 36 with AL4 (-6.8 dB, where the floating-point
       decoder loses 4 of 1,000), where the fitted AL4 table cuts 898 of the 990
       frames the model decodes correctly. A table fitted on the K = 56 frames
       at -8.0 dB (516 in steps 0 to 4, rising to 2,361) loses no extra frame
       at -8.0 or -7.2 dB and leaves 77.4% of the noise-only cycles, so fitted
       tables for the other levels remain possible. Tables fitted at K = 36 of
       AL1, AL4, AL8 and AL16 were tried and not adopted, because they lose
       more than 1.25% at K = 36 and save nothing at the accuracy points
       (Hunedoara-SCL Decoder, Fitting a class table). Release 1.2 replaced
       the tables by level with one table per level and payload-size class,
       each fitted at the smallest K of its class, and the reset values are
       now those (Hunedoara-SCL Decoder, Metric-stop tables).
     - ``make model`` and ``make figures`` run the reset tables at the three
       points and the PBCH point (K = 56 with AL8), and ``make model`` also
       at K = 36 with every level at its own 1% point, where the reset
       tables add at most one block error to a point's 4,000 frames
       (Hunedoara-SCL Decoder, Metric-stop tables, Results).
   * - M2
     - Without any stop, the model loses 51 of 1,200 frames (4.25%) at K = 56
       with AL8 and -8.0 dB, where the floating-point decoder loses 15. The
       testbench demodulator quantizes with an amplitude of 8 and clips at 31.
       At -8 dB the noise alone has a deviation of about 20 LLR units, so most
       soft bits clip before repetition combining.
     - serious
     - The demodulator model of the accuracy, false-alarm and
       early-termination runs has a gain control that holds the noise at a
       standard deviation of 10 soft-bit units, the same setting for every
       point. At K = 56 with AL8 and -7.92 dB the model then lost 18 to 21 of
       1,500 frames, against 45 at the fixed amplitude. Functional test cases
       keep the fixed amplitude of 8. The gain control was later set to 6
       units (Hunedoara-SCL Decoder, Fixed-point loss at low Es/N0).
     - ``make model`` and ``make figures`` (PBCH point).
   * - M3
     - K = 164 with AL4 (E = 432), a size the AL4 table never saw. The
       floating-point decoder loses 174 of 1,000 frames at -0.6 dB, 34 of
       1,000 at 0.0 dB and 5 of 1,200 at +0.45 dB, so its 1% point lies near
       +0.2 dB. The stop cuts no correct decode at any of the three (the model
       loses 187, 35 and 5 with and without it), but it saves almost nothing
       either. At +0.45 dB the noise-only decodes take 85.5% of a full decode
       with the stop and 86.3% without it.
     - minor
     - The per-class fit of M1 gives large K its own tighter table (table 11,
       fitted at K = 164 with AL4).
     - ``make et-study`` fits that table on the tuning frames of K = 164 with
       AL4. No report run checks it there, so the case is partly covered.
   * - M4
     - Every A from 12 to 140 at every valid AL, noiseless at the model's
       amplitude, three payloads each (1,767 decodes). None is stopped and all
       decode. The normalization sum of a clean decode stays at 0, and the stop
       needs a sum strictly above the limit, so this sweep cannot fail for any
       table.
     - minor
     - A sweep a few dB above each (K, AL)'s 1% point would catch a table that
       is too tight. No such sweep has been written.
     - ``unit/engine:et`` runs the single reset table of the engine vectors.
       The tables by level and class are not covered by a sweep.
   * - M5
     - A level's table is eight registers, so a rewrite takes eight APB
       accesses. A job of that level taken between the first and the last write
       runs with a mix of old and new entries that was never fitted and need
       not rise. The live-register rules name only MSTOP_TABLE[i] and do not
       say that only the job's level is read. Moving the table from 0x0C0 to
       0x300 leaves 0x0C0 unmapped, so 1.0 software gets PSLVERR and keeps the
       reset tables.
     - minor
     - Release 1.1 stated that an engine reads the sixteen entries of the
       job's level at F - 1 and no other, and kept MSTOP_TABLE at 0x0C0 as an
       alias that wrote all five levels. Release 1.2 replaces both with the
       static tables of case A4, and 0x0C0 now holds MSTOP_BOUNDS.
     - ``top:mstop_level_switch`` and ``top:mstop_switch`` (their mid-slot
       writes now fail and change nothing), ``unit/csr`` (the tables and their
       reset values).
   * - M6
     - AL1 and AL16 keep the single table, which loses 80% to 92% of the frames
       at K = 56 AL8 in M1. At K = 36 with AL16 (E = 1728) and -12.0 dB, above
       its own 1% point because the floating-point decoder loses none of 1,000
       frames there, the model loses 62 without the stop and 984 with it (922
       of its 938 correct decodes are stopped). At -11.0 dB it loses 11 and
       938. AL1 was not run.
     - serious
     - As M1. The tables of AL1 and AL16 reset to 4095.
     - ``make model`` runs K = 36 with AL1 and with AL16 at their own 1%
       points, with the reset tables. K = 164 with AL16 was not run, so the
       case is partly covered.

Three checks found no fault. At the three accuracy points, on the first 2,000
report frames of each in ``make model``, the model loses 0.90%, 0.95% and 0.90% without the stop
and 0.90%, 1.05% and 1.15% with it. With early termination on and off, the
engine and CRC vectors generated again (plain, early termination, fast nodes and the
build without early termination) equal the committed ones,
and on 360 model decodes with the per-level tables (six (K, AL) points, half of
them noise-only) every decode that was not stopped gave the same matches,
metrics and active paths as with early termination off. The arithmetic has no
overflow, because the product is at most 4095 x 127 = 520,065 and the limit at
most 32,504, below the 65,535 at which the normalization sum saturates. A mean
of 0 sets every limit to 0, so such a decode stops at its first nonzero
normalization sum, which is harmless because it cannot succeed.

Stop tables by code class and adaptive list review
--------------------------------------------------

The redesign of the metric-stop tables (one table per aggregation level and
payload-size class) and the adaptive list were reviewed before their design work
in the same way, with the requirements and the whole architecture in hand. The
review confirmed the size of the register file, that a table copy fits inside the
shortest job, and that a second pass adds about 1e-6 false alarms a decode, so
neither the second pass nor the margin of two paths threatens the false-alarm
target. It found the seven cases below.

.. list-table::
   :header-rows: 1
   :widths: 5 33 10 30 22

   * - Case
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - A1
     - Engine 0 decodes job A (AL16, K = 164) while job B (AL1, K = 40) loads
       into its other channel buffer. A table copy made during B's load
       overwrites the one table register that A is using, so the rest of A,
       and with the adaptive list its whole second pass, runs on B's
       thresholds.
     - serious
     - The table is copied at the start of the job's decode, in one cycle
       through a read port that both engines share, with at most one cycle's
       wait when both start together, and it is kept until the job retires.
     - ``unit/engine:table_copy``, ``unit/engine:table_copy_abort``,
       ``unit/engine_fast:table_copy`` and ``unit/engine_fast:table_copy_stress``
       (a job of another level and class loads behind a decoding job, and each
       result differs under the partner's table), ``unit/csr`` (both engines
       asking in one cycle, every class at its boundary K), ``top:mstop_classes``
       (every level and class in one slot, and two jobs that start together,
       which holds only at the present design's timing), ``a_copy_before_use``.
       Covered.
   * - A2
     - Every job escalates with early termination off. The 480-cycle allowance
       of an L = 2 pass left out the lead-in before engine 1's first decode
       (walk 320, first descriptor miss 140, two loads on one combine buffer
       348), so engine 1's last job ends at about 41,768 and the strobe at
       41,625 drops it.
     - serious
     - The lead-in is in the budget. An L = 2 pass takes at most 450 cycles at
       N = 512 with the gate and the restart, which requires the PE sharing
       of four slots per path, and the model counts the L = 2 forks on the
       real frozen sets before the RTL changes.
     - ``top:al_throughput`` and ``top/no_et:al_throughput`` (64 noise-only
       decodes of N = 512, every job escalating, early termination off, within
       41,600 cycles), ``unit/engine_fast:al_cycles`` (each L = 2 pass at N = 512
       within 450 cycles with the gate and the restart). Covered.
   * - A3
     - An escalated job takes up to 450 + 800 cycles, which reads against the
       800 cycles that one engine decode may take.
     - serious
     - No change to the target. An escalated job is two engine decodes, so the
       800-cycle limit applies to each pass, and the slot bound holds with
       every job escalating.
     - ``unit/engine_fast:al_cycles`` (each pass of every DCI K at N = 512 against
       its own limit) and the top-level cycle limits of the top testbench per descriptor
       (450 for a list-of-2 result, 1,250 for an escalated job). Covered.
   * - A4
     - A table takes several APB writes, and a copy can fall between them, so
       a job gets a table that nobody fitted. A boundary raised between a
       job's class choice and its copy gives it a table fitted at a larger K.
       The expected result would then depend on the design's timing.
     - serious
     - The tables and the class boundaries are static configuration, written
       only while the block is disabled and holds no work (STATUS.CFG_IDLE),
       and otherwise the write completes with PSLVERR and changes nothing. The
       class is found at the copy.
     - ``top:mstop_static``, ``top/no_et:mstop_static`` and
       ``top/one_engine:mstop_static`` (writes while enabled, while a slot
       decodes and while disabled with work left fail and change nothing, then
       the writes after CFG_IDLE act on the next slot), ``top:mstop_switch`` and
       ``top:mstop_level_switch`` (the mid-slot writes of release 1.1 now fail),
       ``unit/csr`` (the rule, byte lanes, reset values), ``a_static_hold``.
       Covered.
   * - A5
     - In a build with the adaptive list and without early termination, the
       gate's class and unnormalized metric belonged to the metric stop, which
       that build leaves out.
     - minor
     - The class boundaries and the normalization sum are kept whenever either
       feature is built.
     - ``top/no_et:al_mix``, ``top/no_et:gate_static`` and
       ``unit/engine_no_et:al_quiet`` run the adaptive list in a build without
       early termination, and ``top/no_et:mstop_classes`` the tables there. Covered.
   * - A6
     - MARGIN_THRESH raised between the engine's escalation decision and the
       result writer's filter: the engine takes a match and does not escalate,
       the result writer drops it, and the job ends with neither result. An
       enable cleared in mid-pass gives a similar mix.
     - minor
     - Each job latches its enables and MARGIN_THRESH at its decode start. The
       engine flags first-pass matches against its latched threshold, and the
       result writer follows the flag.
     - ``top:al_switch`` and ``top:al_margin_switch`` (AL_ENABLE and
       MARGIN_THRESH written in mid-slot, each job checked against the values it
       latched), ``unit/result`` (the write follows the engine's flag, not the
       live register). Covered.
   * - A7
     - The test that early termination on and off give the same descriptors
       fails with the adaptive list on, because a stop that ends the first
       pass changes what the gate sees.
     - minor
     - The test runs with the adaptive list off as before, and with it on
       checks every job in which neither stop ended the first pass.
     - ``top:et_pair`` and ``top/no_al:et_pair`` (with the list on, the jobs in
       which no stop ended the first pass and no metric stop a later one), and
       ``top:et_switch`` with the list off. Covered.

CCE-energy pre-screen review
----------------------------

The pre-screen (Hunedoara-SCL Architecture, CCE-energy pre-screening) was reviewed
before its design work in the same way, with the requirements and the whole
architecture in hand. The reviewer also computed the threshold statistics from the
quantized soft-bit distribution, with the noise at 6 soft-bit units and the clip at
31. The review found the seven cases below.

.. list-table::
   :header-rows: 1
   :widths: 5 33 10 30 22

   * - Case
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - E1
     - Entry 0 names an empty AL4 set with four sizes, and entry 5 names the same
       set with size 0. If the screen retired job 0 as soon as its verdict came,
       the request of entry 5 would find a retired job and set a pending bit that
       nothing clears, so the slot would never end. A PBCH entry and a DCI entry
       that share a job fail in the same way.
     - serious
     - The screen only records a verdict bit per job. Screened jobs retire in the
       bucket pass, which runs after the walk has linked every entry to its jobs,
       and no engine result of the slot can retire during it.
     - ``top:screen_shared`` (an empty AL4 set named with four sizes by entry 0
       and again by entries 5 and 9, and an empty PBCH region that a PBCH entry
       and two AL8 DCI entries with A = 32 share, every record and the slot end
       checked, then the same slot with the screen off).
   * - E2
     - A single threshold per level, fitted at the level's accuracy point,
       screens 1.3% of the valid K = 56 AL4 candidates and about 20% of the
       K = 36 AL4 candidates at their own 1% points, because a smaller payload
       works at a lower Es/N0.
     - serious
     - One threshold per level and payload-size class (the class of the stop
       tables), each fitted at the smallest K of its class at that K's own
       floating-point 1% point, kept in the static register file.
     - ``make screen-study`` (the reset threshold of every level and class from
       the exact energy distribution, with its screen rates) and ``top:screen_mix``
       (the reset thresholds in the RTL on every level and class).
       ``make figures`` runs the RTL at the reset thresholds, and no valid
       frame was screened at any point, K = 100 with AL4 included
       (Hunedoara-SCL Decoder, Results on the RTL).
   * - E3
     - A screen that takes two cycles a job falls behind a walk that creates a
       job every cycle, which pushes the first offer past 320 cycles. Done in two
       pipeline stages, the read, the alignment, a 16-term add and the compare
       come to about 6 ns against 3 ns.
     - serious
     - One job a cycle in three stages: read, align and mask, then a carry-save
       reduction, then the final add with minus T x AL, whose sign is the
       verdict. The bucket pass waits about three cycles for the last verdict.
     - ``make synth`` of the scheduler and the first-offer figure of
       ``unit/sched``. ``top:screen_static`` holds its last slot, with 24 of its
       56 jobs screened, to 41,600 cycles.
   * - E4
     - A screen rate of 1 in 10,000 valid candidates cannot be shown on a few
       thousand tuning frames, because 0 screened of 4,000 still allows 7.5 in
       10,000 at 95% confidence.
     - minor
     - The model computes the screen rate exactly from the distribution of the
       sum, and checks that computation against counted frames at a higher rate.
     - ``make screen-study`` and ``make model-test`` (the exact rate against
       candidates counted at a higher rate).
   * - E5
     - A TLAST comes in the strobe cycle with the swap at its earliest. An energy
       write a few cycles later that takes the current ingest half writes the
       wrong half, and the sealed half keeps an energy from two slots back beside
       a set valid bit.
     - minor
     - The energy write carries its half, and the turn does not swap the halves
       until the write has landed.
     - ``unit/ingest`` (TLAST in the strobe cycle). ``top:straddle`` already
       has a TLAST in the strobe cycle but runs with the screen off.
       ``top:screen_store`` sends the last CCE of the store with its TLAST in
       the strobe cycle, quiet and loud in the same half two slots apart.
   * - E6
     - A strobe lets drop mode drop job j while the screen still has j in flight,
       and the screen then retires j a second time a cycle later.
     - minor
     - The screen pipeline is part of the walk's idle condition, and a strobe
       discards the verdicts in flight.
     - ``top:screen_strobe`` (strobes 40, 110, 160 and 400 cycles after the turn
       of a 64-entry slot in which 32 of the 64 jobs are screened, with each
       entry's record, the job states and the counters of the cut slot checked),
       ``top:screen_strobe_walk`` (strobes every other cycle from 96 to 124
       cycles after the turn, and two during the walk, where every job must be
       dropped) and ``unit/sched`` (random strobes, some with verdicts in
       flight).
   * - E7
     - If a threshold of 0 still screened all-zero candidates, a top-level test
       that feeds all-zero soft bits to get equal path metrics would no longer
       reach an engine.
     - minor
     - The screen has an enable bit that is sampled at the turn, a threshold of
       0 screens nothing, and such tests turn the screen off.
     - ``top:screen_equal_metrics`` (all-zero candidates decoded with the screen
       off, screened with it on, and decoded again with every threshold at 0).
       No earlier top-level case feeds all-zero soft bits, and every earlier case
       writes CTRL = 3, which turns the screen off.

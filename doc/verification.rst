Hunedoara-SCL Verification
==========================

Every unit is checked against the reference model in ``dv/model``, which was
written from the interface and decoder specifications. Most units have a testbench
of their own under ``dv/unit``, and the top-level testbench under
``dv/top`` replays case files of the model on the default build and on each build
option. The scheduler, the CCE store, the sorter and the pointer tables are also
proved with SymbiYosys (Formal proofs). Everything that CI runs is reached through
``make ci``, and ``.ci/run`` installs the Python packages (NumPy and py3gpp 0.6.0)
and calls it.

Test command
------------

``make ci`` runs the steps below in groups sized for the memory of a 24 GB machine.
Each group prints its wall time, processor time and the machine's load. Tests that
fail on the design as it stands are listed in ``dv/known_failures.txt``. A listed test
is reported as a known failure only when it fails as described under Known failures,
and every other failure fails the run. A listed test that passes fails the
run as well (``UNEXPECTED PASS``), so the list and the README's known issues are
brought up to date with the fix.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Target
     - Checks
   * - ``make tables-check``
     - The generated constant tables match their generator, and every test, run,
       proof and make target named in the design review exists.
   * - ``make lint``
     - Verilator ``-Wall`` and slang on the five shipped builds, waivers in
       ``rtl/lint/``.
   * - ``make elab``
     - Yosys elaborates each build and finds no latch, combinational loop,
       undriven or multiply driven net.
   * - ``make model-test``
     - The reference model's self-tests.
   * - ``make test``
     - Every unit and top-level testbench, with the budgets of the cycle figures
       (Hunedoara-SCL Architecture, Measured figures).
   * - ``make coverage``
     - Merged line, branch and cover-point coverage against 90%, waivers in
       ``dv/coverage_waivers.txt``.
   * - ``make mutants``
     - The one-line RTL faults of ``dv/mutants/table.tsv``, each against the test
       that the table names, or proved equivalent to the design.
   * - ``make formal-sva``, ``make formal``
     - The proof properties as concurrent assertions in the unit testbenches, and
       the SymbiYosys proofs.

Known failures
~~~~~~~~~~~~~~

A listed run may fail on its budget verdict and nothing else. Every testbench that holds
a run to a cycle budget (the engine, scheduler, code, CRC and rate-recovery unit benches
and the top-level bench, each with its build variants) keeps its measured figures and
judges the budget only after every other check of the run has passed. A miss then ends
the run with one ``$fatal`` whose message starts with ``budget miss:``.
``scripts/run_tests.py`` reports a failed listed run as ``KNOWN FAILURE`` only if the
simulator exited with 1 and the log holds no pass mark, no time-out and exactly two
error lines, which are that ``$fatal`` and the ``$stop`` line that Verilator prints
for it on the same source line. Any other failure is a ``FAIL``, listed or not. A
coverage check listed in the file is a known failure when its figure alone falls short.

We checked the rule with a fault planted in a copy of the RTL. The line
``.final_i    (crc_final),`` of the result stage instance in ``hnd_scl`` became
``.final_i    (crc_final ^ crc_final_t'(!FastNodes)),``, which flips payload bit 0 of
every RNTI index 0 match of the plain engine and leaves the match count alone. With the
testbenches and runner described here, ``unit/engine:cycles`` and
``top/plain:throughput`` both give ``FAIL`` on the payload (job 0 match 0, and
descriptor 0 not expected), while on those of commit 6624901 both gave
``KNOWN FAILURE``, because the top-level run ended on the slot budget before it compared
any descriptor.

Run times
~~~~~~~~~

The runs below are of ``.ci/run`` on a clean clone with an empty HOME, most of
them on a machine shared with layouts. The aim is half an hour.

.. list-table::
   :header-rows: 1
   :widths: 20 20 12 48

   * - Commit
     - Cores, load
     - Total
     - Steps
   * - a824feb
     - two (``taskset``), 7 to 13
     - 2,919 s
     - tables-check 2 s, model-test 94 s, lint 144 s, elab 431 s, test and
       coverage 1,478 s (132 passed, 2 known failures), mutants 594 s (35 killed,
       2 waived), formal-sva 246 s, formal 170 s, 72 minutes of processor time
       in all
   * - 8e23fbe
     - eight (``JOBS=3``), 4 to 12, beside layouts
     - 2,643 s
     - lint 78 s, model-test 80 s, elab 574 s, test and coverage 1,234 s (193
       passed, 2 known failures), mutants 515 s (failed: M65 shared its line with
       M61 in one build, so its line was gone), formal-sva 214 s, formal 105 s,
       about 144 minutes of processor time in all
   * - 12f4880
     - eight, 5 to 9
     - 1,393 s
     - elab 303 s, test and coverage 657 s, mutants 227 s, formal-sva 127 s,
       formal 79 s
   * - 0e8b27a
     - four (``taskset``), 7 to 13
     - 1,663 s
     - elab 333 s, test and coverage 870 s, mutants 236 s, formal-sva 136 s,
       formal 88 s
   * - d9dbb72
     - eight, five jobs, beside a layout
     - 2,388 s
     - tables-check 1 s, model-test 52 s, lint 54 s, elab 719 s, test and
       coverage 1,052 s (189 passed, 2 known failures), mutants 384 s (42 rows),
       formal-sva 153 s, formal 80 s, about 129 minutes of processor time in all
   * - 094615a
     - two (``taskset -c 0,1``), 3 to 14, beside two full syntheses
     - 3,187 s
     - tables-check 1 s, model-test 76 s, lint 158 s, elab 548 s, test and
       coverage 1,830 s (237 passed, 2 known failures, and the coverage file check
       failed on ``hnd_ingest``, which has had its file waiver since), mutants
       530 s (64 rows passed), formal-sva 140 s, formal 139 s, about 94 minutes of
       processor time in all
   * - 0fd2dc3
     - four (``taskset``), 3 to 7, beside one full synthesis
     - 1,780 s
     - tables-check 1 s, model-test 47 s (60 passed), lint 63 s, elab 263 s, test
       and coverage 942 s (237 passed, 2 known failures, 99.3% of lines, 99.7% of
       branches, 110 of 110 cover points), mutants 365 s (64 rows passed),
       formal-sva 119 s, formal 89 s
   * - 37a943e
     - five (``taskset``, ``JOBS=5``, ``ELAB_JOBS=1``), 4 to 9, beside one layout
     - 2,317 s
     - tables-check 2 s, model-test 43 s (62 passed), lint 52 s, elab 507 s, test
       and coverage 1,074 s (278 passed, 2 known failures, 99.3% of lines, 99.7% of
       branches, 116 of 116 cover points), mutants 480 s (64 rows passed),
       formal-sva 144 s, formal 112 s, about 115 minutes of processor time in all
   * - cae5fb3
     - five (``taskset``), 3 to 7, beside one layout
     - 1,689 s
     - tables-check 1 s, model-test 28 s (62 passed), lint 42 s, elab 263 s, test
       and coverage 1,009 s (278 passed, 2 known failures, 99.3% of lines, 99.7% of
       branches, 116 of 116 cover points), mutants 229 s (64 rows passed),
       formal-sva 99 s, formal 89 s, about 86 minutes of processor time in all
   * - 714c082
     - five (``taskset``), 2 to 7, beside one layout for the first 8 minutes
     - 1,030 s
     - tables-check 1 s, script-test 2 s (35 passed), model-test 22 s (62 passed),
       lint 32 s, elab 156 s, test and coverage 526 s (278 passed, 2 known failures,
       99.3% of lines, 99.7% of branches, 116 of 116 cover points), mutants 235 s
       (64 rows passed), formal-sva 62 s, formal 51 s, about 56 minutes of
       processor time in all
   * - 5c50002
     - five (``taskset``), 1 to 6, alone
     - 2,669 s
     - tables-check 1 s, model-test 67 s (62 passed), lint 63 s, elab 407 s, test
       and coverage 1,412 s (278 passed, 2 known failures, 99.3% of lines, 99.7% of
       branches, 116 of 116 cover points), mutants 562 s (64 rows passed),
       formal-sva 169 s, formal 119 s, about 153 minutes of processor time in all

Coverage
--------

Every bench is built with coverage except the build-option benches
(``top/no_et``, ``top/one_engine``, ``top/plain``, ``top/no_al``,
``unit/engine_no_et`` and ``unit/engine_no_et_no_al``) and the
figures benches (``top/figures`` and ``unit/engine_figures``). Their ``coverage``
file says ``off``, or ``points`` for ``top/no_et`` and ``top/one_engine``. Those two
are built with cover points alone, because the testbench's PBCH points of those
builds are reached only there. Every run is judged either way.

``unit/engine_no_et_no_al`` builds the engine with neither early termination nor the
adaptive list, which no shipped build combines. It is there for the one line that only
that combination elaborates, the tied-off table request (mutant M47).

``unit/sched_layout`` runs the scheduler bench at the layout sizes (16 entries and 16
jobs), for the completion bound of larger tables (Formal proofs, Bound for larger
tables). Its ``coverage`` file says ``off``, so the merge sees the scheduler at its
shipped sizes alone.

``unit/csr_no_al`` runs the register bench on a block built without the adaptive
list (``AdaptiveList = 0``). There CTRL.AL_ENABLE and every GATE_THRESH read 0 and
keep no write, BUILD bit 6 reads 0, and a GATE_THRESH write outside CFG_IDLE still
ends with PSLVERR. The bench has no ``coverage`` file, so it is built with full
coverage like the other unit benches.

In the last run with every bench built with coverage, the build-option benches
added no line, branch or cover point. The merge with and without them gave the same
3,033 of 3,036 lines, 870 of 872 branches and 52 of 52 cover points. In the merge of
release 1.1 the two benches with cover points add ``PbchDescNoEtBuild_C`` and
``PbchDescOneEngine_C`` and no line or branch. Leaving the other benches out, and
compiling the generated C++ at -O1 rather than Verilator's -Os, which halves the
top-level coverage build, cut the processor time of ``make test coverage`` in CI
from 135 to 44 minutes.

The ``.ci/run`` of commit 0e8b27a reached 3,203 of 3,224 lines (99.3%), 932 of 932
branches and 74 of 74 cover points (52 in the units and 22 PBCH points in the
top-level testbench). On the release 1.2 tree, the coverage data of a ``.ci/run``
merged with the waivers of this release gives 3,259 of 3,274 lines (99.5%), 960 of
960 branches and 77 of 77 cover points (``make coverage``). The ``.ci/run`` of
commit d9dbb72 (Run times), with the adaptive list in the RTL, reached 99.6% of the
lines, 99.9% of the branches and 86 of 86 cover points. The ``.ci/run`` of commit
8e23fbe, with the new top-level cover points of the adaptive list, reached 3,486 of
3,502 lines (99.5%), 1,022 of 1,024 branches (99.8%) and 96 of 96 cover points. Its
two unreached branches are the saturation of the normalization sum in
``hnd_scl_list`` and the odd level of the penalty-sum tree in ``hnd_scl_nodecap``,
which no build has (the lane count is a power of two) and which has since been
removed. Line coverage is below
its release 1.0 figure. The lines that no run reaches are the bank check
``banks_distinct`` of ``hnd_ratercv``, an elaboration-time function that Verilator
counts as code but that runs only when the design elaborates. No waiver was added
for it. Since the soft-bit store was split for its layout, ``hnd_ingest`` holds only
the instances of the store and its two energy slices and their wiring, in which
Verilator places no coverage point, so it has a file waiver like ``hnd_top``. From release 1.2 on Verilator places no coverage point in ``hnd_pkg`` at
all, so the release 1.1 waiver of the lines of ``al_cces()`` and ``al_e_bits()``
now names the whole file, and the reset-table function of release 1.1 that was
counted there as unreached is gone. The two controller lines and the branch that release 1.1 lost are reached
again by the directed engine jobs of ``dv/tests/cases/engine_directed.txt``
(Reference model, Vector files). The lent write of the LLR memory no longer has an
arm that only random start values reached, and the holes between the carrier
registers are read through the carrier view, whose ``default`` arm the register
bench now reaches.

Cover points
~~~~~~~~~~~~

The cover points of the test plan are ``HND_COVER`` statements in the unit that sees
each event, and every name ends in ``_C``. The units also hold cover points of their
own for corner cases of their internals, named ``c_`` and the event (for example
``c_evt_stall`` in ``hnd_scl_evtq``). ``make coverage`` requires every ``HND_COVER`` of
the units and of the testbench to be hit.

* ``hnd_result``: ``Al1NotDetected_C`` to ``Al16Dropped_C``, one per aggregation level
  and outcome, when the status record of a walked entry that is valid and has all its
  CCEs is taken for writing. ``DescRingWrap_C`` and ``StatRingWrap_C`` when a record
  is issued to ring position 0 after at least one full lap.
* ``hnd_code``: ``ModeRepeat_C``, ``ModePuncture_C`` and ``ModeShorten_C`` when a job
  leaves with that mode, ``CacheHit_C`` and ``CacheMiss_C`` on a descriptor lookup.
* ``hnd_scl_nodeseq``: ``NodeRate0_C``, ``NodeRate1_C``, ``NodeRep_C``, ``NodeSpc_C``
  and ``NodeSplit_C`` when the controller takes a node of that class (fast build only).
  ``NodeSplit_C`` counts nodes below the root whose parent was split.
* ``hnd_scl_ctrl``: ``MetricStop_C`` and ``AllFailedStop_C`` when a decode ends on the
  metric stop or with every path marked failed.
* ``hnd_ingest``: ``BothHalvesHeld_C`` when the stream waits while the ingest half is
  sealed and the decode side still holds the other half.
* ``hnd_csr``: ``IrqSlotDone_C``, ``IrqDescWritten_C``, ``IrqRingOverflow_C``,
  ``IrqBusError_C``, ``IrqStreamError_C`` and ``IrqOverrun_C`` when that interrupt
  cause is set.

The PBCH events are seen only across the ports, for example a status record together
with the table that software committed. So these points sit in a monitor of the
top-level testbench (``tb_top_cover``), which watches the APB, the slot strobe and the
W channel, keeps its own copy of both configuration banks, and numbers the slots by the
turns since reset. It cannot see the swap cycle, so it ignores every strobe within 16
cycles of a turn. The one-engine and no-early-termination benches are built with cover
points alone, so that the points of those builds count as well. The points are these,
and a record of a valid entry means one that is valid and has all its CCEs:

* ``PbchRecDetected_C``, ``PbchRecNotDetected_C``, ``PbchRecEarlyTerm_C`` and
  ``PbchRecDropped_C``: the record of a walked PBCH entry has that outcome (not
  detected and dropped only for a valid entry).
* ``PbchRecFormInvalid_C``, ``PbchRecRangeInvalid_C``, ``PbchRecMissingCce_C`` and
  ``PbchRecLostDesc_C``: a PBCH record has pbch_form, cce_range without pbch_form,
  missing_cce, or lost_desc.
* ``PbchDescEtOn_C`` and ``PbchDescEtOff_C``: a PBCH descriptor has early_build and
  et_enabled set, or et_enabled clear. ``PbchDescNoEtBuild_C`` and
  ``PbchDescOneEngine_C``: it has early_build clear, or follows a BUILD read that gives
  one engine.
* ``PbchSharedJob_C``: a PBCH entry and an AL8 PDCCH entry that selects a 32-bit size,
  on the same carrier and first CCE, both get records of valid entries in one slot.
  ``PbchSharedLostOneKind_C``: in such a pair only one record has lost_desc.
* ``PbchDescOnPdcchEntry_C`` and ``RntiDescOnPbchEntry_C``: the entry field of a PBCH
  descriptor names a PDCCH entry, or that of an RNTI descriptor a PBCH entry.
  ``PbchSlotWithDci_C``: a slot has a PBCH descriptor and an RNTI descriptor.
* ``PbchRegionEnd_C`` and ``PbchStoreEnd_C``: a valid PBCH entry ends exactly at the
  carrier's CCE_COUNT, or at store address 256.
* ``PbchStrobePending_C``: a turn starts while a PBCH entry of an older slot has no
  record yet. ``PbchResetPending_C`` and ``PbchResetInDescriptor_C``: reset is asserted
  while such an entry has no record, or while a PBCH descriptor has some but not all of
  its W beats accepted.

The cover points of the adaptive list are given in its own section below (Adaptive
list), and those of the pre-screen in CCE-energy pre-screen.

Mutants and proofs
------------------

``dv/mutants/table.tsv`` holds 68 mutants. In the ``.ci/run`` of commit 37a943e,
``make mutants`` killed 59 and proved 5 equivalent. Two rows are waived and M75 and M77
are pending, each with its reason in the table. Rows drawn from lines that later changes
removed have left the table, and the table's header says why for each.

Rows M51 to M65 were written by hand on the RTL lines that the adaptive list added or
rewrote (``git diff 269ee7a -- rtl/``). They keep away from the engine's controller,
gate, result stage and LLR memory and from ``hnd_result``, whose adaptive-list lines
were still changing. Each is a slip that a designer could make on its line, and each
was run alone (``python3 scripts/mutants.py run --only M51`` and so on), and all fifteen
were killed. Rows M66 to M76 were drawn from the lines of the pre-screen, the registered
energy read, the escalation gate and the masked sorter inputs. M75 survived its run
alone. With ``||`` in place of ``&&`` on its line, the sorter takes an active
candidate's metric in cycles without a load, and an inactive candidate's metric in a
load. The sorter ranks inactive candidates without their metric and the placement reads
only survivors, so ``hnd_scl_list`` differs only at ``place_now_src_o`` and
``place_now_bit_o`` in cycles without a placement, where every reader gates them with
``place_now_o``. We ran the list as Yosys elaborates it in Icarus, before and after a
generic ``synth``, with the costs unknown between passes and in idle slots. The mutant
left unknown values on those two ports between placements, never in a placement and
nowhere else, and the design left none. The two-state benches cannot see the difference.
``dv/mutants/equiv.tcl`` fails on the row and leaves the 192 bits of the sorter's input
metrics unproven, and these do differ in reachable states. M75 therefore stays pending.

.. list-table::
   :header-rows: 1
   :widths: 8 30 34 28

   * - Row
     - Line
     - Slip
     - Killed by
   * - M51
     - ``hnd_csr``, AL_ENABLE reset
     - resets to 1
     - ``unit/csr``, control outputs after reset
   * - M52
     - ``hnd_csr``, CTRL write
     - AL_ENABLE takes the ET_ENABLE bit
     - ``unit/csr``, control outputs
   * - M53
     - ``hnd_csr``, BUILD
     - bit 6 set from EarlyTerm
     - ``unit/csr_no_al``, BUILD read
   * - M54
     - ``hnd_csr``, CNT_ESCALATED read
     - reads the CNT_MISSING_CCE count
     - ``unit/csr``, read data
   * - M55
     - ``hnd_csr_mstop``, GATE_THRESH decode
     - every word from the gate on hits
     - ``unit/csr``, PSLVERR of a hole
   * - M56
     - ``hnd_csr_mstop``, GATE_THRESH write
     - takes the odd-entry field of the word
     - ``unit/csr``, read data
   * - M57
     - ``hnd_sched``, escalation count
     - counts without a retirement
     - ``unit/sched``, slot statistics
   * - M58
     - ``hnd_result_beats``, beat 3
     - escalated taken from al_enabled
     - ``unit/result``, descriptor compare
   * - M59
     - ``hnd_pmsort``, survivor limit
     - short flag taken a stage early
     - ``unit/pmsort``, assertion ``a_survivors``
   * - M60
     - ``hnd_pmsort``, survivors
     - one survivor too many
     - ``unit/pmsort``, assertion ``a_survivors``
   * - M61
     - ``hnd_scl_fork``, short-pass forks
     - Rate-1 and SPC counts swapped
     - ``unit/engine_fast:al_quiet``, assertion ``a_fork_range``
   * - M62
     - ``hnd_scl_walk``, shared channel word
     - address scaled by 8 rather than 4
     - ``unit/engine_fast:al_quiet``, list compare
   * - M63
     - ``hnd_scl_chbuf``, quad read of b
     - offset assumed a multiple of four
     - ``unit/engine_fast:al_quiet``, list compare
   * - M64
     - ``hnd_scl_node``, lent-PE flag
     - flag of the other bank
     - ``unit/engine_fast``, list compare
   * - M65
     - ``hnd_scl_fork``, short-pass forks
     - Rate-1 forks on two bits, as SPC
     - ``unit/engine_no_et:al_quiet``, list compare

The table names a bench or a single run of one. A bench alone stands for its first two
runs, and ``bench:label`` for that run. The first two runs of ``unit/engine_fast``
keep the adaptive list off, so the engine rows of the adaptive list name
``unit/engine_fast:al_quiet``. The mutants of a bench share one build where their
lines allow it, and the unmutated design runs each run that they name once, as the
control. M53
needs ``unit/csr_no_al`` because EarlyTerm and AdaptiveList are both 1 in
``unit/csr``, so there the mutant line gives the same value. M63 is seen only at
N = 32, where the second half of the channel starts at word 2, so ``share_pairs``
(N = 64) misses it and ``al_quiet`` kills it. M65 sits on the line of M61, and the mutants of one bench share a
build, so it names the ``al_quiet`` run of ``unit/engine_no_et``, which adds that
bench's build to ``make mutants``.

Three kills come from assertions in the RTL rather than from the testbench's compare
(M59, M60 and M61). They still count, because a design assertion fails the run like
any other error.

The fifteen rows add about two minutes of processor time to ``make mutants``,
measured on the shared machine with two jobs. Nearly all of it is the build of
``unit/csr_no_al`` for M53 (about 100 s), which no other row needs. The control run
of ``al_quiet`` on the existing ``unit/engine_fast`` build takes 10 s, and a killed
run stops at its first error, so each of the other rows adds at most 5 s (M64, two
runs) and most add under a second. A run of all the ``unit/engine_fast`` rows
together (``python3 scripts/mutants.py run --only M31,M33,M61,M62,M63,M64``) and
of all the ``unit/csr`` rows together killed every one.

A mutant in state ``equivalent`` is not simulated. Its module is read from our tree
and from a copy with the mutant line, as the elaboration check reads it, and Yosys
proves the two equal by induction (``dv/mutants/equiv.tcl``). The mutant passes only
when the proof completes, so an error, a time-out or an unproven point fails it.

The proofs, their sizes, depths and run times are given in the formal document
(Formal proofs). The full-size scheduler check is bounded at depth 20, and the
completion bound of the scheduler is also checked in simulation by ``make
formal-sva`` in the ``fair`` run of ``unit/sched``, and for larger tables by the
``fair_`` runs of ``unit/sched`` and ``unit/sched_layout``.

Top-level cases
---------------

Each run of ``top`` replays one case file of ``dv/tests/cases/``, which
``gen_top_cases`` writes from the model with the bus timing, stream gaps and APB
waits of the case. The testbench compares every descriptor and status record, and
every counter and pending interrupt that the case reads, with the model. The cases of
the first two releases are listed below.
The live-register, register-block, adaptive-list and pre-screen cases are described
in their own sections.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Run
     - Checks
   * - ``top:carriers``
     - Four carriers with their own RNTIs and store regions, two entries each, one
       DCI a carrier.
   * - ``top:al_levels``
     - A DCI at every aggregation level, and an AL16 entry with four sizes over
       noise.
   * - ``top:rm_boundary``
     - Payloads either side of the boundary between puncturing and shortening
       (K = 47 and 48 at AL1, 94 and 95 at AL2), alone and two to an entry.
   * - ``top:same_set_prio``
     - Entries of different priorities that name the same CCE set and size
       (design review, R8).
   * - ``top:equal_sizes``
     - A carrier with three equal sizes, named by one entry and by several
       (design review, S1).
   * - ``top:overlap``
     - A DCI at AL2 inside candidates of AL1, AL4, AL8 and AL16 that overlap it.
   * - ``top:all_rntis``
     - DCIs under several RNTI indices, two indices holding the same value (the
       lower one is reported), and a DCI under an RNTI that the carrier does not
       have.
   * - ``top:invalid``
     - Every invalid-entry reason, alone and together, and entries missing a CCE
       on two carriers, beside valid entries.
   * - ``top:strobe_pending``
     - A strobe while results wait behind a held AW channel (design review, R5).
   * - ``top:close_strobes``
     - A second strobe 150 cycles after a turn, held for two cycles, so it also
       counts one strobe error (design review, R6).
   * - ``top:stall_queue``
     - Six strobes while the status records of a 64-entry slot are held up, which
       closes slots and loses two (design review, S4).
   * - ``top:straddle``
     - A CCE straddling the strobe, and a TLAST in the strobe cycle (design review,
       R7).
   * - ``top:commit_strobe``
     - An entry write and a COMMIT in the strobe cycle, and a table-only rewrite
       every slot (design review, R9).
   * - ``top:empty_table``
     - Slots with TABLE_COUNT = 0 before and after a slot with entries (design
       review, S3).
   * - ``top:full_ring``
     - A status ring of four records that loses five records of a slot, then a
       second slot (design review, S3).
   * - ``top:bus_error``
     - SLVERR responses in two slots. The records still count as written, and
       ERR_BUS, BUS_ERR_STATUS and the interrupt follow the errors.
   * - ``top:reset``
     - A reset while the first descriptor burst is part-way out, and one in the
       middle of a stream packet and of a held APB write, which completes after
       the reset. The registers read their reset values, the unmapped offsets
       answer PSLVERR, and the next slots decode.
   * - ``top:throughput``
     - 64 decodes of N = 512 with early termination off, held to the slot budget
       (Hunedoara-SCL Architecture, Measured figures).
   * - ``top:random1`` to ``top:random3``
     - Four slots each of random carriers, sizes, RNTI masks and tables, with
       merged and invalid entries, missing CCEs and random bus timing. The odd
       seeds turn the adaptive list on.
   * - ``top:lost_desc``
     - Twelve detected jobs at a descriptor ring of four, then exactly a ring's
       worth.
   * - ``top:framing``
     - Every framing error (early TLAST, a one-beat packet, no TLAST, TUSER
       changed inside a packet and on the TLAST beat, a bad packet after a good
       one), then the same addresses well framed.
   * - ``top:lost_part``
     - Jobs that match two RNTIs at rings of one and four descriptors, where which
       descriptor is lost depends on the order in which the engines finish.
   * - ``top:pbch_mix``
     - PBCH and PDCCH entries of four carriers in one slot, with early termination
       on and then off.
   * - ``top:pbch_four_sizes``, ``top:pbch_shared``, ``top:pbch_region_end``,
       ``top:pbch_invalid``, ``top:pbch_lost_desc``
     - The PBCH cases of the design review (P1 to P3).
   * - ``top:pbch_strobe_pending``
     - A strobe while PBCH jobs wait behind a stalled bus.
   * - ``top:pbch_reset``
     - Resets while PBCH jobs decode, once with the first PBCH descriptor burst
       part-way out and once a few hundred cycles after a strobe.

``top/plain`` runs the cases from ``carriers`` to ``random3``, and ``top/no_et``,
``top/no_al`` and ``top/one_engine`` the subsets named in their run lists, each from
case files written for that build.

Unit run lists
--------------

A unit bench's runs differ only in the seed and the options on their line of the
``runs`` file. Runs named ``seed1``, ``seed2`` and so on are random runs on their own
seeds. The engine, scheduler and CRC benches name their runs after the stimulus,
which their options set as follows.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Option
     - Stimulus
   * - ``+vectors``, ``+trace``
     - The model's vector or trace file that the run replays.
   * - ``+serial``
     - One engine job at a time, for the cycle figures and the clipping counts.
   * - ``+ready_pct``, ``+write_pct``
     - Percent of cycles with the result ready high, and with a channel-buffer
       write offered.
   * - ``+abort``, ``+abort_offer``, ``+abort_root``, ``+abort_pass``
     - Aborts at random, while a result is on offer, during a root read, and in
       either pass of an escalated job. A run with aimed aborts fails if none met
       its target.
   * - ``+resets``, ``+resets_second``
     - Resets in mid-traffic, and resets during a second pass.
   * - ``+stall``, ``+crc_hold``
     - The CRC event queue held full, and the apply stage of ``hnd_crc`` held.
   * - ``+port_wait``
     - Waits on the shared table port of ``hnd_csr_mstop``.
   * - ``+grid``, ``+k_step``, ``+grid_al``
     - The cycle runs, which add the codes of ``code_masks.txt`` at every K step
       and hold each N = 512 decode, or each pass with ``+grid_al``, to its limit.
   * - ``+pbch``, ``+table_copy``, ``+al_mix``, ``+al_overlap``, ``+shared_pes``,
       ``+g_clip``
     - Requirements on the run, which fails without a PBCH match, a job loaded
       behind a decode on another table, the mix of adaptive-list outcomes, a load
       during a second pass, reads and node words on shared PEs, or g clipped both
       ways (Saturation of g).
   * - ``+screen``, ``+first_screen``, ``+pass_cut``, ``+fair``, ``+full``,
       ``+turns``
     - In ``unit/sched``, the percent of turns with the screen on, a first slot with
       none, some or all jobs screened, strobes aimed at the bucket pass, slots
       within the fair environment of the completion bound, full job tables, and
       the number of turns.
   * - ``+self``, ``+random``, ``+et_off``, ``+timing``
     - In ``unit/crc``, codewords encoded by the testbench, random event lists
       against its reference state with flushes and one reset, early termination
       off, and a first phase without gaps that holds the event rate and the
       final-check latency to their limits.

Live registers
--------------

Live-register writes are checked against the table of the interface specification
(Hunedoara-SCL Interface, Live registers), in which a write takes the new value,
the old value, or either. The runs are ``top:et_switch``, ``top:margin_switch`` and
``top/no_et:et_switch``, and for PBCH jobs ``top:pbch_et_switch`` and
``top/no_et:pbch_et_switch``, which reuse the write cycles of ``et_switch``. The
adaptive-list runs ``top:al_switch`` and ``top:al_margin_switch`` are described below.

The turn takes CTRL.SCREEN_ENABLE and the commit pending bit in its strobe cycle, so a
write in the cycle before is the last one that reaches the slot of that turn.
``top:write_before_strobe`` writes SCREEN_ENABLE on, off and on again, and then COMMIT
with a table half as long, each with its access cycle right before the strobe (script
command ``STROBEA``). Each slot must screen as the new enable says and walk the new
table. ``top:screen_enable_strobe`` and ``top:commit_strobe`` cover the other side,
a write in the strobe cycle itself, which the turn must not take.

From the adaptive list on, an engine latches MARGIN_THRESH together with ET_ENABLE
and AL_ENABLE when it takes a job, and the result writer follows the engine's
accept flag. The testbench therefore judges a MARGIN_THRESH write by the decode row
of the table, the one for ET_ENABLE, in every build.

The metric-stop tables and the class boundaries are static configuration from
release 1.2 on. ``top:mstop_switch`` and ``top:mstop_level_switch`` keep the
mid-slot writes of release 1.1 and now check that each one ends with PSLVERR and
changes neither the read-back nor any decode. ``top:mstop_static`` (also on the
one-engine, no-early-termination and no-adaptive-list builds) writes the tables and boundaries while
the block is enabled, while a slot decodes and while it is disabled with work left,
all refused, and then after STATUS.CFG_IDLE, when the next slot must use them.
``top:mstop_classes`` decodes every level and class in one slot with twenty
distinct tables, chosen so that each job's outcome differs under the table of its
neighbouring class and level.

The mid-slot write cycles were chosen from one run of the default build. So they
land on the old-value limit of a decode or a match only while the design's timing
stays as it is. The new-value side is tested only at its limit after the strobe,
which the specification gives as safe rather than tight. In the same way,
``top:mstop_classes`` has both engines ask for their tables in the same cycle only
at the present timing, and only the cover point ``c_both_ask`` of ``hnd_csr_mstop``
shows that it does.
The walk and the swap cycle cannot be seen at the top-level ports either, so the
strobes of ``top:screen_strobe_walk`` (96 to 124 cycles after the turn) and the earliest
swap of ``top:screen_store`` hit their windows only at the present timing.

Register block
--------------

``top:regs`` checks the register map as software sees it, with every expected value
from the model's own copy of the map in the interface specification. It reads every
mapped register at reset, and reads and writes every unmapped word offset, which must
read 0 and end with PSLVERR. It writes all ones to every read-only register, which
must end with PSLVERR, and then reads every register again to show that none of
those writes changed anything. It then writes all ones to each kind of read-write
register and reads back only its fields, with TABLE_COUNT at 64 and CCE_COUNT at 256,
and writes through single byte lanes, where the clamps act on the merged value (for
example 0x1C0 through lane 0 of a CCE_COUNT of 256 stores 256). COMMIT must set only
on a 1 through lane 0, and the STREAM_ERROR bit of a bad packet and the sticky bus
error must clear only on a 1 through lane 0. A read at offset 0x003 returns ID.
A slot whose carrier and entries were written through byte lanes must then decode
as the model does. ``top/no_al:regs`` runs the same case on the build without the
adaptive list, where AL_ENABLE and every GATE_THRESH read 0.

``make model-test`` compares the register header with this map. It reads the
register map, the field table, the carrier record, the interrupt causes and the
descriptor and status record tables of the Interface specification and checks every
offset, field position and width and every named constant of
``sw/include/hnd_regs.h`` against them, together with ID 0x484E0103 and the reset
values of BUILD, CTRL and STATUS built from their fields. A header value that no
check compares fails as well, so a new macro needs its place in the specification
first. The header holds no reset values beyond ID and the gate's no-limit entry, and
no access types, so the reset values and access types of the other registers are
checked only by the benches. The same self-test compares the model's own register
map and access types with the specification.

``unit/csr`` writes each of the sixteen PSTRB patterns to CTRL, MARGIN_THRESH,
MSTOP_BOUNDS and every MSTOP_TABLE, GATE_THRESH and SCREEN_THRESH register and
expects the merged value under the field masks. With CFG_IDLE clear, first through
ENABLE and then through work left over, every pattern to the static registers must
end with PSLVERR and change nothing, and every read-only register refuses every
pattern. IRQ_PENDING, BUS_ERR_STATUS and COMMIT act only through lane 0. The error
counters stay saturated through writes and W1C, and a reset asserted while events,
turns, slot counters and table requests are in flight clears them and the latched
per-slot counters. The first access after that reset reads CNT_SCREENED in one
case and writes a SCREEN_THRESH in the other. The reset values of CTRL,
MARGIN_THRESH, the gate entries and the screen thresholds are read from the model's
``mstop_reset.txt``.

``top:reset_screen_al`` and ``top/no_al:reset_screen_al`` reset three times with the
pre-screen and the adaptive list on: 40 cycles after a turn, once a descriptor burst
is part-way out, and in a stream packet with a SCREEN_THRESH write held across the
reset. After each reset CTRL reads 0xA, and MARGIN_THRESH, the gate and screen
thresholds, the per-slot counters (CNT_ESCALATED and CNT_SCREENED among them) and
the error counters read their reset values, the held write and the framing error of
the cut packet aside. The next slot, with both features on again, must decode as the
model says, and its first entry is a DCI whose first CCE is the packet offered in
the first cycle after the reset. In ``top/no_al`` the AL_ENABLE writes have no
effect.

The testbench also fails a case file that ends without its END line, so a file cut
short cannot pass on the checks that it reached.

Adaptive list
-------------

With the adaptive list a job is one or two passes, and the model gives both
(``top_model`` over ``adaptive.decode_job`` and ``adaptive.gate_rule``). A job runs
with the ET_ENABLE, AL_ENABLE and MARGIN_THRESH that it latched, and its gate entry
is the GATE_THRESH of its own table. Entry 4095 sets no limit, so at the reset
entries every first pass without an accepted match escalates. The testbench compares
the new fields of descriptor beat 3 (list, al_enabled and escalated) like the rest
of the beat, and CNT_ESCALATED with the other per-slot counters.

The adaptive list is off after reset. The cases of earlier releases keep it off,
except ``random1`` and ``random3``, and every case below turns it on where its
build has it.

The cycles field of a descriptor covers both passes of a job, and the testbench
holds every descriptor to the limit of its own passes: 450 cycles for a job that
ended after its list-of-2 pass, 800 for a single pass with a list of 8, and 1,250
for an escalated job. A pass of an escalated job cannot be seen at the ports, so
the per-pass limit of 800 is checked in the engine bench.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Run
     - Checks
   * - ``top:al_mix``
     - Jobs found by the first pass, jobs found only after escalating and
       escalated jobs left undetected share each slot, with early termination on,
       then off, then with a MARGIN_THRESH that refuses the weaker matches. The
       generator checks that every kind is present.
   * - ``top:al_pbch``
     - PBCH jobs and shared PBCH and DCI jobs that escalate, found as PBCH or as
       DCI by the second pass, beside noise and first-pass finds. The generator
       checks in every build with the list that each slot reports an escalated
       PBCH match of a PBCH job and an escalated PBCH match and RNTI match of
       shared jobs.
   * - ``top:al_switch``, ``top:al_margin_switch``
     - AL_ENABLE, and MARGIN_THRESH with the adaptive list on, written early and in
       mid-slot (design review, A6). Each job must match the results of the values
       it latched, old or new as the live-register rule demands.
   * - ``top:et_pair``
     - The same slot with the adaptive list off and early termination on and off,
       then with the list on (design review, A7). Off, every job that the metric
       stop did not end must give the same descriptors both ways. On, the same holds
       for every job in which no stop ended the first pass and the metric stop did
       not end the second. The generator checks this on the model's results, and
       the testbench holds the design to those results slot by slot.
   * - ``top:gate_static``
     - GATE_THRESH writes while enabled, while a slot decodes and while disabled
       with work left, all refused with PSLVERR and no change. After STATUS.CFG_IDLE
       the entries are written, partly through byte lanes, and the next slot
       escalates each job by its own table's entry (0, 0x400 or 4095).
   * - ``top:al_throughput``
     - 64 noise-only decodes at N = 512 (K = 164 and 163, AL8) with early
       termination off, so that every job escalates. The slot must end within
       41,600 cycles (design review, A2).
   * - ``top:al_found_throughput``
     - The slot of ``al_throughput`` with a weak DCI on each of its 32 CCE sets,
       which only the second pass finds. All 64 jobs escalate and 32 report, so
       besides the slot time every descriptor is held to the limit of its passes,
       which noise alone cannot show. On commit 12cfcf1 the slot ended 38,617 cycles
       after its strobe and the largest descriptor gave 1,199 cycles against the
       limit of 1,250 (``python3 scripts/run_tests.py top``).
   * - ``top:al_et_throughput``
     - The slot of ``al_throughput`` with early termination on. Every job still
       escalates, and the slot must end within 41,600 cycles. It ended 27,338
       cycles after its strobe (``python3 scripts/run_tests.py top``).
   * - ``top:al_et_found_throughput``
     - The slot of ``al_found_throughput`` with early termination on, held to the
       same slot and pass limits. On the RTL of commit 8db8245 the slot ended 32,605
       cycles after its strobe and the largest descriptor gave 1,201 cycles against
       1,250.
   * - ``top:al_strobe``
     - Two slots in which every job escalates are cut by a strobe about 2,500
       cycles in, one with weak DCIs that only the second pass finds and one with
       clean DCIs whose first-pass matches a MARGIN_THRESH of 0x180 refuses. A cut
       job leaves no descriptor from either pass. An empty slot follows each pair
       and must latch 0. Then a reset comes in mid-slot with the list on, after
       which CTRL reads 0xA, every GATE_THRESH 4095 (one was 0x400) and
       CNT_ESCALATED 0, and the next slot runs with the list off.

The counters of a cut slot are overwritten when the next slot ends, so
``al_strobe`` reads them as software would, with CNT_SLOT before and after the
others (script command ``CNTWAIT``), and the testbench judges them at the next
check against the status records. In a slot where the model escalates every job,
CNT_ESCALATED must equal the jobs that the records show completed, which is also
CNT_JOBS. A job dropped in either pass therefore counts in neither. In a slot that
met a live-register write with the list on in either setting, as in ``al_switch``
and ``al_margin_switch``, each job ran with one of the two settings. There
CNT_ESCALATED must lie between the number of jobs that the model escalates under
both settings and the number it escalates under either (script line ``CNTRANGE``).

The port monitor of the top-level testbench (``dv/top/tb_top_cover.sv``) has ten
adaptive-list cover points beside its PBCH points. They are seen from the
descriptors and the APB:

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Cover point
     - Hit by
     - Run
   * - ``AlDescFirstPass_C``
     - a descriptor of a first pass with a list of 2
     - ``al_mix``
   * - ``AlDescEscalated_C``
     - a descriptor of an escalated job, list of 8
     - ``al_mix``
   * - ``AlDescListOff_C``
     - a descriptor with al_enabled 0 in a build with the list
     - ``al_switch``
   * - ``AlEscalatedEtOn_C``, ``AlEscalatedEtOff_C``
     - an escalated descriptor with early termination on, and off
     - ``al_mix``
   * - ``AlPbchEscalated_C``
     - an escalated PBCH descriptor
     - ``al_pbch``
   * - ``AlSharedEscalated_C``
     - an escalated descriptor of a job that a PBCH and a PDCCH entry share
     - ``al_pbch``
   * - ``AlEnableMidSlot_C``
     - a CTRL write that changes AL_ENABLE while a slot has records to come
     - ``al_switch``
   * - ``AlMarginMidSlot_C``
     - a MARGIN_THRESH write with the list on while a slot has records to come
     - ``al_margin_switch``
   * - ``AlCntEscalated_C``
     - a read of CNT_ESCALATED that is not 0
     - ``al_mix``

The monitor prints its hits of these points at the end of every run, so they can
be seen without a coverage build. ``make coverage`` counts them with the other cover
points (Run times, commit 8e23fbe and later).

``top/one_engine`` runs every case above but ``al_switch`` and ``al_margin_switch``,
whose mid-slot write cycles were placed for two engines. Its slot time is reported
rather than held to the limit, and its descriptors are held to theirs. ``top/no_et``
runs every case above, which covers the adaptive list without early termination
(design review, A5).
``top/no_al`` is the build without the adaptive list (``-GAdaptiveList=0``). Its
CTRL.AL_ENABLE and GATE_THRESH read 0 and every job is one pass with a list of 8. It
runs every case above, where ``al_switch`` checks that the AL_ENABLE writes change
nothing, and the release 1.1 cases that touch CTRL, MARGIN_THRESH, PBCH jobs and the
reset values.

The mid-slot write cycles of ``al_switch`` and ``al_margin_switch`` (T + 1,400 and
T + 2,400) were placed from the model's pass lengths, before the engine had the
adaptive list. On its first version they filled every class of the live-register
rule (7 and 9 jobs that had to keep the old value, 25 and 23 that could take
either), and they keep doing so only while the design's timing stays near it.

CCE-energy pre-screen
---------------------

The model screens a job when the energy of its CCEs is below T x AL, with T the
SCREEN_THRESH entry of its level and class and the enable that its slot took at the
turn (``sched.screen_jobs``). A screened job has no decode and no descriptor, and its
entries report it in the per-size screened bits of the status record (bits 73:70).
The testbench compares those bits with the rest of the record word and CNT_SCREENED
with the other per-slot counters. It also fails any descriptor that names the key of
a screened job (carrier, first CCE, AL and A), which the JOB lines of the case file
give. CNT_JOBS counts only the jobs that an engine decoded.

Two unit benches check the pre-screen on its own. ``unit/ingest`` sums the magnitudes
of every packet in its own model of the store and compares both energy read ports
with it in every cycle. Its packets hold random soft bits, all -32, all 31, all 0,
all -31 or a mix of these, and the largest magnitudes in lanes 12 to 15 of beat 6,
which must not count. Every run must read back the energy of a CCE whose TLAST came
in the strobe cycle with the swap at its earliest (design review, E5), a CCE cut by
the seal must read as invalid, and ``energy_pending_o`` must hold at least one swap.
``unit/sched`` screens every job of its random tables against the energies and
thresholds that it drives, and compares the screened bits of every record, the
dispatch order without the screened jobs and the screened count of the slot
statistics. A strobe while STATUS.WALKING is high comes before the bucket pass, so
there every job of the slot must be dropped, screened or not. For a strobe after the
walk the testbench follows the pass timing of Hunedoara-SCL Architecture (Screened
jobs). The pass starts in the first cycle with STATUS.WALKING low and takes two jobs a
cycle, and a screened job enters the retire register one cycle after its step.
Counting jobs in creation order and the cycles of the pass from 0, job i must
therefore read screened if the strobe comes after cycle floor(i/2) + 1, and dropped
otherwise. For example, a strobe in cycle 2 of the pass leaves jobs 0 and 1 screened
and drops job 2 onward. The ``pass_cut``, ``pass_split`` and ``pass_split_full`` runs
draw the strobe cycle within the pass, and each must reach a slot whose screened jobs
the strobe splits into retired and dropped ones (cover point ``c_strobe_in_pass``
marks a strobe that comes before a screened retire). ``unit/sched_layout`` runs
``pass_split`` as well, at 16 jobs. The check failed, as it should, in two slips of
the prediction made on a copy: with the outcome of job 3 of a struck slot inverted
(``pass_cut`` and ``pass_split``), and with every screened retire expected one cycle
earlier (``pass_split`` and ``pass_split_full``). On a copy with the design's
assertions compiled out, a screened retire let through in the strobe cycle failed
``pass_cut`` and ``pass_split`` at a record. The thresholds of the bench include
0, 1 and 2, 3347 to 3349 and 4095, and some halves hold every CCE at 0 or at 3348.
Each run of 150 turns or more must reach, with the screen on, a screened and a kept
job at every level and among the sets that cross a row of 16 energies, a verdict that
the second row of a set decides and one that CCE 255 decides, S = T x AL and
S = T x AL - 1 with T above 0, a job energy and a limit T x AL of 32,768 or more,
screened jobs named twice and named by both kinds, and strobes with verdicts in
flight. ``first_none``, ``first_mixed`` and ``first_all`` start with 64 entries of
four sizes and the screen on, with none, some or all of the jobs screened, and hold
the first offer of that slot (with all screened, its last record) to 320 cycles.

Every case of an earlier release writes CTRL with SCREEN_ENABLE clear, which turns
the screen off, and none writes a threshold, so their expected results stay as they
were. Every case reads CNT_SCREENED with the other per-slot counters. The CNT lines of
the new cases have ten values, and where a line has nine the testbench expects the
number of screened jobs that the slot's records show, which is 0 with the screen off. The reset cases
(``reset``, ``pbch_reset``, ``al_strobe`` and the reduced ``gate``) changed with the
register map. After a reset they read ID 0x484E0103 and CTRL 0xA, ``reset`` also reads
CNT_SCREENED and the twenty SCREEN_THRESH entries, and 0x0BC, 0x424 and 0x8E4 left its
list of unmapped offsets.

``screen_mix``, ``screen_pbch_empty`` and the last slot of ``screen_counters`` run at
the reset thresholds, and ``screen_thresh_limits`` writes the ends of the range. The
other cases write their own, 200 + 60 x class + 10 x level energy units a CCE, which
rise with the class as the fitted ones do, so that they do not change when the study is run again. The soft bits of a screened or
nearly screened set are written to an exact energy: between the limits T x AL of an
entry's two sizes, one below the higher limit, or exactly on it, which is not
screened. Some of these soft bits are 31 and -32, which counts as 31. Quiet CCEs,
with magnitudes of 0 to 2 (about 130 a CCE), are screened by every threshold, and
noise at the functional amplitude (about 690 a CCE) and the DCIs are above every
written threshold. Note that the functional amplitude is not the gain control of the
figures runs, so the reset thresholds screen more of these candidates than the
written ones do (48 of the 56 jobs in each of the first two slots of
``screen_static``). Sets of AL2, AL4 and AL16 cross a row of 16 energies in the store.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Run
     - Checks
   * - ``top:screen_mix``
     - Screened and decoded jobs on every carrier and level at the reset
       thresholds (Hunedoara-SCL Decoder, CCE-energy pre-screen), 24 of 56 jobs
       screened, with early termination on and then off. Every two-size entry is
       screened on one size and decoded on the other. Both slots are held to the
       41,600-cycle budget.
   * - ``top:screen_pbch_empty``
     - Two PBCH regions that the demodulator left empty (every soft bit 0) are
       screened at reset, so they no longer pass as the all-zero PBCH block,
       beside a real PBCH, a noise region and a DCI that are decoded.
   * - ``top:screen_static``
     - SCREEN_THRESH writes while enabled, while a slot decodes and while disabled
       with work left, all refused with PSLVERR and no change. After
       STATUS.CFG_IDLE the entries are written, partly through byte lanes, and the
       next slot screens 24 of its 56 jobs on every carrier and level, with entries
       screened on one size and decoded on the other. That slot is held to the
       41,600-cycle budget.
   * - ``top:screen_enable_switch``
     - CTRL.SCREEN_ENABLE written 20 and 200 cycles after the turn, on and then
       off. Each slot screens exactly as the enable stood at its turn.
   * - ``top:screen_shared``
     - Entries that meet on a screened job (design review, E1): an empty AL4 set
       with four sizes named again by later entries, and an empty PBCH region
       shared by a PBCH entry and A = 32 AL8 DCI entries. Then the same slot with
       the screen off, where the empty PBCH region passes as the all-zero block.
   * - ``top:screen_strobe``
     - Strobes 40, 110, 160 and 400 cycles after the turn of a 64-entry slot with
       32 screened jobs (design review, E6). Every entry gets one record, no job
       is seen both screened and dropped, and the cut slot's counters (read with
       ``CNTWAIT``) follow from its records.
   * - ``top:screen_equal_metrics``
     - All-zero candidates, PBCH and DCIs from AL1 to AL16 (design review, E7).
       With the screen off they reach an engine, each PBCH as a match with
       margin 0. With the screen on they are all screened, and with every
       threshold at 0 they reach an engine again.
   * - ``top:screen_occupied``
     - Candidates that carry a valid codeword for an RNTI the carrier does not
       monitor, from 10 dB down to -5 dB. None is screened and none gives a
       descriptor. With early termination on 22 of the 24 entries end early,
       with it off none does, and a MARGIN_THRESH of 4095 refuses the two DCIs
       of our own that sit among them.
   * - ``top:screen_strobe_walk``
     - The 64-entry slot of ``screen_strobe`` cut 24 and 60 cycles after the
       turn, while its 96 requests are still walked, where every job that the
       walk created must be dropped and none screened. Then strobes every other
       cycle from 96 to 124 cycles after the turn, across the end of the walk,
       the last verdicts and the bucket pass (design review, E6). On the
       present design the first screened jobs retire before a strobe at 106.
   * - ``top:screen_thresh_limits``
     - Thresholds at the ends of their range on every level. DCIs sent at full
       scale hold exactly 108 x 31 a CCE, so T = 3348 decodes and finds them,
       while T = 3349 and T = 4095 screen them. T = 0 decodes all-zero sets. In
       the next slot T = 1 screens a set of AL - 1 units and decodes one of
       exactly AL, T = 2 decodes full-scale DCIs (53,568 units at AL16), and
       T = 4095, written as 0xFFFFFFFF, screens all-zero sets and a full-scale
       AL16 DCI (4095 x 16 = 65,520). An AL2 set ends at store address 255.
   * - ``top:screen_enable_strobe``
     - CTRL.SCREEN_ENABLE written in the strobe cycle, on and then off. The slot
       of that turn keeps the old value and the next slot takes the new one.
   * - ``top:screen_store``
     - Two packets for one address, where the last decides the energy: loud
       then quiet is screened, quiet then loud is decoded. A good packet
       followed by a short one leaves its entry missing a CCE, and a good one
       after the short one makes the CCE valid again. The last CCE of the
       store arrives with its TLAST in the strobe cycle, loud, quiet and loud
       two slots apart in the same half, so an energy written into the wrong
       half would be seen (design review, E5).
   * - ``top:screen_al``
     - The screen and the adaptive list on together. Quiet sets are screened
       beside DCIs found by the first pass, DCIs found after escalating and
       weak ones that escalate and stay undetected, with early termination on
       and then off, and CNT_SCREENED and CNT_ESCALATED are both compared.
   * - ``top:screen_counters``
     - CNT_SCREENED over five slots: 24 and then 20 screened jobs, 0 with the
       screen off, 0 for an empty table and 24 again, each read in full after
       the check, and a write to it refused with PSLVERR. A reset while a slot
       with screened jobs decodes leaves CNT_SCREENED at 0, CTRL at 0xA and
       every SCREEN_THRESH at its reset value, and the next slot screens by
       the reset thresholds.

``top/one_engine``, ``top/no_et`` and ``top/no_al`` run ``screen_mix``,
``screen_static``, ``screen_thresh_limits`` and ``screen_al``, and ``top/no_et``
also runs ``screen_occupied``, where no entry ends early. In ``top/no_al`` the
AL_ENABLE write of ``screen_al`` has no effect, so every job there is one pass. The
one-engine build reports its slot time rather than holding it to the budget, as for
the other cases.

The port monitor has thirteen pre-screen cover points, printed at the end of every run
beside the adaptive-list points.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Cover point
     - Hit by
     - Run
   * - ``ScreenedEntry_C``
     - a walked record with a screened size
     - ``screen_static``
   * - ``ScreenedSize0_C`` to ``ScreenedSize3_C``
     - a screened job at each size position
     - ``screen_static``
   * - ``ScreenedPbch_C``
     - a PBCH record with its job screened
     - ``screen_shared``
   * - ``ScreenedBesideDecoded_C``
     - a PDCCH record with one size screened and another decoded
     - ``screen_static``
   * - ``ScreenedInCutSlot_C``
     - screened and dropped records in one slot
     - ``screen_strobe``
   * - ``ScreenEnableTurn_C``
     - a turn that takes another SCREEN_ENABLE than the turn before
     - ``screen_enable_switch``
   * - ``ScreenEnableMidSlot_C``
     - a CTRL write that changes SCREEN_ENABLE while a slot has records to come
     - ``screen_enable_switch``
   * - ``ScreenThreshRejected_C``, ``ScreenThreshAccepted_C``
     - a SCREEN_THRESH write with PSLVERR, and one without
     - ``screen_static``
   * - ``CntScreened_C``
     - a read of CNT_SCREENED that is not 0
     - ``screen_static``

Every run of this section, on the default build and on the one-engine,
no-early-termination and no-adaptive-list builds, and every run of ``unit/ingest`` and
``unit/sched`` passed on the RTL of commit 31253c8 (``python3 scripts/run_tests.py
--jobs 2`` with the runs named). The benches were checked against slips of their own
expected values: ``unit/sched`` with S <= T x AL as the rule, or with screened jobs
expected to retire after a strobe during the walk, ``unit/ingest`` with -32 counted as
32 or with lanes 12 to 15 of beat 6 counted, ``top:screen_thresh_limits`` with
S <= T x AL, ``top:screen_enable_strobe`` with the new enable taken at the strobe,
``top:screen_store`` with the first packet of an address deciding its energy, and
``top:screen_strobe_walk`` with every cut taken as a cut during the walk. Each failed.

Feature interplay
-----------------

The features of releases 1.1 to 1.3 were each tested mostly on their own. The table
below pairs the three that add jobs of a new kind (PBCH, the adaptive list and the
pre-screen) with the others and with each other, and names the default-build runs
that have both in one slot or one event. It was read from the run list and the test
plan, and the soak, which runs outside CI, is left out. Runs in parentheses are the
interplay runs of this section, which fill the pairs that had none.

.. list-table::
   :header-rows: 1
   :widths: 19 27 27 27

   * - Feature
     - PBCH
     - Adaptive list
     - Pre-screen
   * - Early termination
     - ``pbch_mix``, ``pbch_et_switch``
     - ``al_mix``, ``et_pair``
     - ``screen_mix``, ``screen_al``
   * - MARGIN_THRESH
     - none (``mix_carriers``)
     - ``al_mix``, ``al_margin_switch``
     - ``screen_occupied`` (``mix_live``)
   * - Live writes
     - ``pbch_et_switch``
     - ``al_switch``, ``al_margin_switch``
     - ``screen_enable_switch``, none with AL_ENABLE (``mix_live``)
   * - Strobe with work left
     - ``pbch_strobe_pending``
     - ``al_strobe``
     - ``screen_strobe``, none with escalations (``mix_strobe``)
   * - Full descriptor ring
     - ``pbch_lost_desc``
     - none (``mix_full_ring``)
     - none (``mix_full_ring``)
   * - Bus errors
     - none (``mix_random1`` to ``mix_random4``)
     - none (``mix_random``)
     - none (``mix_random``)
   * - Reset
     - ``pbch_reset``
     - ``al_strobe``
     - ``screen_counters``, none with the list (``mix_reset``)
   * - PBCH
     -
     - ``al_pbch``
     - ``screen_pbch_empty``, ``screen_shared``
   * - Adaptive list
     -
     -
     - ``screen_al``, without PBCH (``mix_carriers``)

The interplay runs share one slot layout. Each of the four carriers has eleven
entries over 64 CCEs with the sizes 40, 32, 24 and 100, and the screen thresholds of
the other pre-screen cases. On every carrier an AL4 set holds a DCI that only the
second pass finds, others a clean DCI, quiet CCEs or a weak DCI that escalates and
stays undetected, an AL4 entry with two sizes is screened on one and decoded on the
other, and an AL4 set is named again with a second size. The PBCH region at CCE 24
is shared by a PBCH entry and an A = 32 PDCCH entry. It holds a PBCH that only the
second pass finds on carrier 0, quiet CCEs that the screen retires on carrier 1, an
A = 32 DCI that only the second pass finds on carrier 2 and a clean PBCH on carrier
3. The generator checks on the model's results that every carrier has screened,
first-pass, escalated and missed jobs, and that the PBCH regions come out as
placed.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Run
     - Checks
   * - ``top:mix_carriers``
     - The layout above with early termination on, off, and on with a
       MARGIN_THRESH of 0x40. CNT_SCREENED and CNT_ESCALATED are compared with the
       other counters, and each slot is held to the 41,600-cycle budget.
   * - ``top:mix_strobe``
     - Slots of the layout cut by a strobe 130, 700, 1,600 and 3,200 cycles after
       their turn, as the bucket pass ends and while escalated jobs are in their
       first or second pass. Each cut is followed by a whole slot of the layout,
       and the counters of the cut slot are read with ``CNTWAIT``.
   * - ``top:mix_live``
     - CTRL writes 1,400 and 2,400 cycles after the turn and in the third cycle
       that switch ET_ENABLE, AL_ENABLE and SCREEN_ENABLE together, each in a slot
       that also meets refused SCREEN_THRESH and GATE_THRESH writes. Each job keeps
       the ET and AL values it latched and each slot screens as its turn found the
       enable. Then a MARGIN_THRESH write in mid-slot with every feature on, and new
       screen thresholds and gate entries of 0x400 written after STATUS.CFG_IDLE,
       which the next slot must use.
   * - ``top:mix_full_ring``
     - A descriptor ring of four entries that the finds of the layout overflow,
       with early termination on and then off. The lost_desc bit of every record
       must match the descriptors that the ring lacks, and ERR_DESC_OVF their count.
   * - ``top:mix_reset``
     - Resets with every feature on: 1,500 cycles into a slot, in its first
       descriptor burst, and in a stream packet with a CTRL write (ET_ENABLE and
       AL_ENABLE, screen off) held across it. In the first cycle after each reset
       a packet with the first CCE of a DCI (after the tail of the cut packet),
       an APB read of ID (after the held write) and a strobe are offered. CTRL, MARGIN_THRESH, the counters, the ring indices and all twenty
       SCREEN_THRESH and GATE_THRESH entries (one gate entry was 0x400) must read
       their reset values, or the held write. The next slot must find that DCI.
   * - ``top:mix_random1`` to ``top:mix_random4``
     - Eight random slots each, in which ET_ENABLE, AL_ENABLE, SCREEN_ENABLE and
       MARGIN_THRESH are drawn again for every slot. Before about a third of the
       slots the block is disabled and, once idle, gets new screen thresholds, gate
       entries (0, 1, 0x400 or 4095) and stop-table writes. The tables and soft bits
       are those of the soak with the pre-screen, so they hold PBCH and shared
       entries, invalid entries and empty sets. Some slots meet a live write in
       mid-slot, write responses with SLVERR or a strobe that cuts them.

``top/one_engine``, ``top/no_et`` and ``top/no_al`` run ``mix_carriers``,
``mix_strobe``, ``mix_reset`` and ``mix_random1`` with the screen and the adaptive
list enabled. In ``top/no_al`` every job is one pass and the generator checks only
the screened and first-pass kinds.

The port monitor has six interplay cover points, printed at the end of every run with
the others. The random runs hit none of them, so each is held up by its directed run.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Cover point
     - Hit by
     - Run
   * - ``MixScreenedEscalated_C``
     - a slot with a screened size and an escalated descriptor
     - ``mix_carriers``
   * - ``MixPbchScreenedEscalated_C``
     - a slot with a screened PBCH record and an escalated PBCH descriptor
     - ``mix_carriers``
   * - ``MixEscalatedCut_C``
     - a slot with an escalated descriptor and a dropped record
     - ``mix_strobe``
   * - ``MixLostDescEscalated_C``
     - a record with lost_desc set in a slot with an escalated descriptor
     - ``mix_full_ring``
   * - ``MixLiveAlScreen_C``
     - a CTRL write that changes AL_ENABLE and SCREEN_ENABLE while a slot has
       records to come
     - ``mix_live``
   * - ``MixResetEscalating_C``
     - a reset while a slot has records to come, with AL_ENABLE set and the
       screen on at its turn
     - ``mix_reset``

In a cut slot, an entry whose one size was detected and whose other size was
dropped keeps the outcome detected and shows the drop only in size_dropped. The
testbench therefore expects IRQ_PENDING.OVERRUN from any record with a dropped size,
not only from a dropped outcome. ``mix_random2`` found this, where the testbench
had expected OVERRUN clear after such a cut.

Every run of ``top`` (the 64 earlier ones and the nine of this section) passed on the
RTL of commit c02b6cc with this testbench, as did the interplay runs of
``top/one_engine``, ``top/no_et`` and ``top/no_al``. The benches were built by
``python3 scripts/run_tests.py --jobs 2`` and the other runs started from their run
lists with the same seeds. Each interplay case was checked against a slip of its own
expected values (a CNT_SCREENED or CNT_ESCALATED one off in ``mix_carriers``, one
descriptor bit in a walked slot of each of the others), and each failed.

Saturation of g
---------------

The engine testbench checks every g result of the PEs against the saturation rule
of the decoder specification, on all 64 lanes of every write. It counts a clipped
sum only in a lane that a live path writes, because the other lanes take their
operands from flops that no path has written, and Verilator fills those with random
start values. The lanes that a path writes depend on how the PEs are used, and a
stage smaller than the word takes only its own lanes.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Write
     - Lanes of a live path
   * - Plain
     - Lanes 0 to 7 of each active slot.
   * - Lent
     - All 64 lanes, for the one path in slot 0, on stages of at least 64 LLRs.
   * - Shared
     - The 32 lanes of slots 0 to 3 for the path in slot 0, and those of slots
       4 to 7 for the path in slot 1.

A run with ``+g_clip`` fails unless g clipped both ways, and ``+g_clip_shared`` asks
the same of the shared writes of list-of-2 passes. The quiet runs of the general
vector sets and ``unit/engine_fast:share_pairs`` carry them. Their clipping comes
from the model's noiseless jobs, whose repetition at the high aggregation levels
brings the channel LLRs close to the limit. Every other run prints the counts and
requires nothing. For example, the ``table_copy`` vectors hold noise-only jobs that
mostly end in a metric stop, and neither the engine nor the model clips in a live
lane on them.

The runs below require clipping. Their counts are the same with Verilator's random
start values and with every flop starting at zero (``+verilator+rand+reset+0``). The
model column counts the clipped g sums of the live paths in the model's decodes of
the same vectors, from a wrapper around the model's g function that is not part of
the repository. It matches the engine exactly where early termination is off.
With it on the engine counts up to 3% more, because in a full pass the controller
sees the CRC marks a few cycles late and goes on decoding until then
(Hunedoara-SCL Architecture, Passes of a job).

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Run
     - High, low
     - On shared PEs
     - Model
   * - ``unit/engine:plain_quiet``
     - 55,316, 29,078
     - 0, 0
     - 55,316, 29,078
   * - ``unit/engine_fast:fast_quiet``
     - 13,136, 8,296
     - 0, 0
     - 12,972, 8,296
   * - ``unit/engine_fast:al_quiet``
     - 5,994, 4,084
     - 2,619, 2,076
     - 5,828, 4,072
   * - ``unit/engine_fast:share_pairs``
     - 824, 941
     - 601, 684
     - not compared, since the run aborts and resets
   * - ``unit/engine_no_et:no_et_quiet``
     - 5,155, 3,582
     - 0, 0
     - 5,155, 3,582
   * - ``unit/engine_no_et:al_quiet``
     - 6,546, 4,247
     - 2,762, 2,195
     - 6,546, 4,247
   * - ``unit/engine_no_al:no_al_quiet``
     - 11,873, 8,675
     - 0, 0
     - 11,710, 8,669
   * - ``unit/engine_no_al:fast_quiet``
     - 13,136, 8,296
     - 0, 0
     - 12,972, 8,296
   * - ``unit/engine_no_et_no_al:no_et_quiet``
     - 5,155, 3,582
     - 0, 0
     - 5,155, 3,582

Soak
----

``make soak`` runs random top-level cases outside CI (``scripts/soak.py``). The model
writes the cases of ``SOAK_SEEDS`` (default 1-100) for the default build and of
``SOAK_OPTION_SEEDS`` (default 1-30) for the no-early-termination, one-engine and
no-adaptive-list builds into ``build/soak/cases/``, and as many pre-screen cases from
``SOAK_SCREEN_SEEDS`` and ``SOAK_SCREEN_OPTION_SEEDS``. The top-level testbench judges
them, at most ``SOAK_JOBS`` (2) at a time. The target fails if any case fails.

The soak cases (``gen_top_cases --soak``) go further than the three fixed random
cases. Each runs three to seven slots on seeds of its own and also draws PBCH
entries, PBCH jobs shared with 32-bit AL8 DCIs, sizes up to A = 140, invalid
entries, candidates from clean to hopeless Es/N0, carriers rewritten between slots,
short packets, level tables, small rings, early termination off and AXI stalls,
holds and error responses. The strobes come held for two cycles, on a packet, with a
COMMIT write or while the block is disabled, and some cut a decoding slot or meet a
stalled bus that closes and loses slots. Resets come at once, in a burst or in a
packet, and one live register may be written in mid-slot.

The plain soak cases (``soak<seed>``) write CTRL with SCREEN_ENABLE clear, as do the
fixed random cases, and they are written exactly as before the pre-screen cases came in.

The pre-screen cases (``gen_top_cases --soak --screen``, named ``soak_screen<seed>``)
draw from seeds of their own and add the pre-screen to everything above. Most of them
(85%) turn it on. Half keep the reset thresholds, and the other half write twenty random
thresholds while the block is idle. A random threshold mostly lies within half of a
reset value either way, one in five lies anywhere from 0 to 3,348, and one in ten is
0, 1, 2, 3,348, 3,349 or 4,095. About a third of the candidates that would otherwise
carry a codeword are empty instead: all zero, quiet (magnitudes of 0 to 2), or written
to one below, exactly at or one above the limit T x AL of one of the entry's sizes, with
T taken from the thresholds and boundaries that the next turn will use. The rest are
noise or DCIs and PBCHs as in the plain cases. SCREEN_THRESH writes join the static
writes, so they are accepted while the block is idle and refused with PSLVERR while it
is enabled or a slot decodes, and a refused write is read back unchanged. Half of the
mid-slot CTRL writes switch SCREEN_ENABLE, which the next turn takes, and the enable
may also change while the block is disabled. After a reset the case reads CTRL and one
SCREEN_THRESH entry against their reset values. Every pre-screen case compares
CNT_SCREENED. At the end the script prints how many screened jobs the passed cases hold,
any carrier and level without one, and the hits of the testbench's pre-screen cover
points.

A failing seed is run again alone with ``make soak SOAK_SEEDS=<seed>
SOAK_OPTION_SEEDS= SOAK_SCREEN_SEEDS= SOAK_SCREEN_OPTION_SEEDS=``, or with the seed
in ``SOAK_SCREEN_SEEDS`` for a pre-screen case, and its log is
``build/soak/top/run_soak<seed>.log`` or ``run_soak_screen<seed>.log``. A seed that
fails on the design is kept as a case in ``dv/tests/cases/`` (``SOAK_KEPT`` or
``SOAK_SCREEN_KEPT`` in the generator), with a run in the bench and a line in
``dv/known_failures.txt``.

The last run, ``make soak SOAK_SEEDS=1-300 SOAK_OPTION_SEEDS=1-100``, passed all 500
cases (300, 100 and 100) in 1,387 s on two jobs of a shared machine, with the
benches already built. A second run of seeds 301 to 600 and 101 to 180 passed all
460 in 1,268 s. Building the three benches without coverage takes about 8 minutes.

The pre-screen cases were run on the RTL of release 1.3 (commit 670741b) through
``scripts/soak.py`` with its build step skipped, on the four benches built beforehand
from that commit, two jobs at a time. Every case passed, and so did the plain cases run
beside them.

.. list-table::
   :header-rows: 1
   :widths: 28 18 22 16 16

   * - Build
     - Plain seeds
     - Pre-screen seeds
     - Passed
     - Screened jobs
   * - Default
     - 1-10
     - 1-600
     - 610 of 610
     - 14,791
   * - No early termination
     - 1-5
     - 1-200
     - 205 of 205
     - 4,498
   * - One engine
     - 1-5
     - 1-200
     - 205 of 205
     - 4,498
   * - No adaptive list
     - 1-5
     - 1-200
     - 205 of 205
     - 4,498

The 1,225 cases took 4,908 s in four runs on a shared machine. The three option builds
screen the same number of jobs, because a seed gives them largely the same stimulus and
the screen looks only at the soft bits. Every carrier and level has screened jobs on every build,
and each of the testbench's thirteen pre-screen cover points was hit on every build. On
the default build alone there were 245 refused threshold writes
(CovScreenThreshRejected), 63 enable writes in mid-slot (CovScreenEnableMidSlot), 1,086
screened PBCH entries (CovScreenedPbch) and 6,861 screened entries in cut slots
(CovScreenedInCutSlot). As a check of the checks, a passing case file with one
CNT_SCREENED value raised by one, or with the size_screened bits of one record cleared,
makes the testbench fail.

Gate-level runs
---------------

``make gate`` runs the synthesis netlist of the reduced build (one engine,
``HND_NMAX`` = 128) in Icarus with the ASAP7 cell models and our own model of the SRAM
macro. It is not part of ``make ci``, because the netlist alone takes up to an hour to
synthesize. The benches and the four cases are described in the architecture document
(Hunedoara-SCL Architecture, Gate-level runs).

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Target
     - Covers
   * - ``make gate-reset``
     - The six control outputs from unknown state through reset and 64 idle cycles.
   * - ``make gate-regs``
     - Nine reset values and ten registers written and read back over APB.
   * - ``make gate-top``
     - ``top_gate``, ``top_gate_levels``, ``top_gate_pending`` and ``top_gate_ring``
       from ``dv/tests/cases/reduced``: DCIs at AL1 to AL16 and noise candidates,
       jobs dropped at a strobe behind a stalled AW channel, and full rings that lose
       records. Every output of the netlist is compared with the RTL run cycle by
       cycle, and the top-level testbench judges the netlist's outputs against the
       reference model.

The gate-level runs leave a good deal out. They simulate only the reduced build, so
the full-size engine (mother codes of N = 256 and 512 and the memories sized for
them) and the arbitration of jobs and results between two engines have not run on a
netlist, and the full default netlist has not been simulated. The netlist is the one
from synthesis, run with zero-delay cell models and no SDF, so the runs check no
timing, and the clock tree and hold buffers of a layout are not in it. The SRAM is
our own model of the macro. The four cases all run with early termination on, the
adaptive list off and the reset tables. PBCH, the adaptive list, live-register
switches, framing and bus errors, lost slots and the builds without early termination,
fast nodes or the adaptive list have therefore not run at gate level. The replay is
cycle based, so a case with a reset in its middle is not supported. The top-level
testbench samples ``irq_o`` only when it reads IRQ_PENDING, so only the comparison with
the RTL run catches an interrupt that differs between those reads. ``make gate-regs``
keeps every APB byte strobe set, so byte strobes are not tested at gate level, and
``make gate-reset`` checks only the six control outputs.

The netlist, the runs on it and their results are given in Hunedoara-SCL
Architecture, Gate-level runs, together with the two X pessimism faults that earlier
netlists showed.

On the netlist of commit cf18f52, ``top_gate_levels`` and ``top_gate_pending`` differed
from the RTL run in the RNTI of a few descriptors (RNTI 0 in place of RNTIs 4 to 7).
The beat's RNTI was selected with the loop index cast to the width of an RNTI index,
and the synthesis frontend kept only the first four RNTIs of that select. Selected by
the loop index itself, the same module synthesized alone (the synthesis step of the
flow with ``HND_TOP=hnd_scl_result``) gives RNTI bits whose input cone holds all eight
RNTIs of the job and all eight bits of ``left_q``. The RTL behaves the same either
way, and both cases pass on the netlist of commit 8761cf3, which has this change.

Checks outside the make targets
-------------------------------

The checks below were run outside the make targets. The equivalence checks were run
by hand with Yosys and are not part of the repository, and the queue search is a
model command that no make target calls.

The CRC event queue does not fill through the ports of an engine or of ``hnd_top``.
With its apply stage free, ``hnd_crc`` holds at most five of its eight events for any
K and information mask, against a controller held to its fastest rates
(Hunedoara-SCL Architecture, Decoding engine). That bound comes from a search by
``python3 -m dv.model.crc_queue``, and it is not a proof. Cover point
``c_evt_stall`` is therefore reached only in the ``crc_hold`` run of the engine
testbench, which holds the apply stage by force, and every other engine run fails
if the queue fills.

The move of the walk position and operand addressing of the engine controller into
``hnd_scl_walk`` was shown equivalent by a Yosys equivalence check of the old and new
controller in the default, plain and no-early-termination builds.

The split of ``hnd_crc`` into its four parts and of ``hnd_scl_node`` into
``hnd_scl_nodecap``, ``hnd_scl_beta`` and ``hnd_scl_fork`` was checked by a
register-matched equivalence check of the old and new modules. Each register was
paired by name and unchanged submodules were black boxes (Yosys and ABC, at
``HND_NMAX`` = 128 and 512). Both splits were proved equal for every input sequence,
with registers without reset starting equal on both sides, and for ``hnd_crc`` it
also held with undefined values modelled. Every run of ``unit/engine``,
``unit/engine_fast`` and ``top`` gives the same output as before the split, line for
line.

The bit split of ``hnd_scl_llrmem`` into two ``hnd_scl_llrslice`` instances was
checked by simulating the old and new memory side by side in Verilator, at
``HND_NMAX`` = 64, 128, 256 and 512, each with ``AdaptiveList`` 0 and 1. Every input
took a random value in every cycle, including combinations that the memory's
assertions rule out, both memories started from all zeros, and the operand
registers and leaf outputs were compared after each of 200,000 clocks per build.
No output differed. This is a simulation and not a proof, and its testbench is not
part of the repository. As a control, with the slice taking the shared block pointer
of the wrong path, the same testbench found 13,715 differing cycles, the first after
29 clocks.

The 40 runs of ``unit/engine``, ``unit/engine_fast``, ``unit/engine_no_et``,
``unit/engine_no_al`` and ``unit/engine_no_et_no_al`` print the same lines after the
split as before, apart from Verilator's own run-time lines and one count, and
``unit/engine:cycles`` fails with the same message. The engine testbench then
counted the clipped g sums over all 64 PE lanes, including lanes that no path uses,
whose operands come from flops that were never written. Verilator gives the flops
their random start values in another order now that the blocks sit in two slices, so
that count differed in every run, by up to 1,155. With every flop starting at zero
(``+verilator+rand+reset+0``), the ``plain_quiet``, ``table_copy`` and
``table_copy_abort`` runs of ``unit/engine`` print the same lines before and after
the split, the count included. Both ``table_copy`` runs then stopped at the check
that g clipped both ways, before and after the split, so every clipped sum that
these runs counted came from unused lanes. The check now counts live lanes only
(Saturation of g).

When the node's ranking moved into ``hnd_scl_rank``, every decision and cycle count
stayed the same. ``unit/rank`` checks every node size against a selection in the
testbench and against the all-pairs rank counting, with random magnitudes, small
alphabets full of ties and all 65,536 patterns of magnitudes 0 and 1 over 16 lanes
(each shared by two lanes in different groups of eight). Every run of
``unit/engine_fast``, the first three runs of ``unit/engine_no_et`` and ``top``, and
``top:throughput`` gave the same output line for line as before the move, down to
every decode's cycle count.

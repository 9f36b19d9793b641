Hunedoara-SCL Decoder
=====================

Every job is one (CCE set, payload size) pair, given by its carrier, its aggregation
level AL, the store address of its first CCE and its payload size A. We write K = A + 24
for the information length of its code and E = 108 x AL for the rate-matched length. The
engine builds the polar code of TS 38.212 for (K, E), recovers N channel LLRs from the
soft bits and decodes them with a CRC-aided successive-cancellation list of up to eight
paths, and every configured RNTI is tested against that one decode. The distributed CRC
and a metric stop end hopeless decodes early, and the reliability margin of a match
decides whether it is reported.

A job also carries a DCI flag and a PBCH flag, which say whether PDCCH entries, PBCH
entries or both name it. The PBCH code of TS 38.212 section 7.1 (A = 32, K = 56,
E = 864) is the code of a DCI with A = 32 at AL8, so the two kinds differ only in the
CRC checks.

The rules below are exact, and a model written from them gives the same decisions,
metrics, payloads, matches and margins as the RTL in every build. A rule that names a
build option applies only to builds that have it. Ports, registers and records are
defined in the interface specification (Hunedoara-SCL Interface).

Number formats
--------------

====================================  ======================  =======================================
Quantity                              Format                  Range
====================================  ======================  =======================================
Input LLR (stream)                    6-bit two's complement  -31 to 31 (the code -32 is read as -31)
Engine LLR                            8-bit two's complement  -127 to 127
Path metric                           12-bit unsigned         0 to 4095, saturating
Normalization sum                     16-bit unsigned         0 to 65535, saturating
Mean channel magnitude (metric stop)  7-bit unsigned          0 to 127
Entry x mean (metric stop)            19-bit unsigned         0 to 520,065
Stop limit, (entry x mean) / 16       15-bit unsigned         0 to 32,504
====================================  ======================  =======================================

A positive LLR favours bit 0. We write h(x) for the hard decision of an LLR x, which is
1 when x < 0 and 0 otherwise, and c(x, u) for the cost of deciding bit u against x,
which is \|x\| when u differs from h(x) and 0 otherwise. A zero LLR therefore costs
nothing either way. ``sat(v)`` clips v to -127..127 and ``satpm(v)`` clips v to 0..4095.

Code construction
-----------------

The mother code length N = 2^n follows TS 38.212 section 5.3.1.2 with n_max = 9 and
n_min = 5:

* n1 = ceil(log2 E) - 1 when E <= (9/8) x 2^(ceil(log2 E) - 1) and 16K < 9E, and
  n1 = ceil(log2 E) otherwise
* n2 = ceil(log2 (8K))
* n = max(min(n1, n2, 9), 5)

The rate-matching mode is repetition when E >= N, puncturing when 16K <= 7E, and
shortening otherwise. Every ratio test is a cross-multiplied integer compare, so nothing
is rounded. On the DCI grid AL1 gives N = 128, AL2 gives N = 256 and AL4 to AL16 give
N = 512. AL1 punctures up to K = 47 and shortens above, AL2 punctures up to K = 94, AL4
always punctures, and AL8 and AL16 repeat.

The sub-block interleaver of TS 38.212 section 5.4.1.1 maps output position m to
J(m) = P(floor(32m / N)) x (N / 32) + (m mod N/32), where P is the 32-entry pattern of
Table 5.4.1.1-1.

The frozen set follows TS 38.212 section 5.3.1.2 without parity-check bits. The
pre-frozen positions are found first:

* With puncturing, J(m) for every m < N - E, and also positions 0 to
  ceil(3N/4 - E/2) - 1 when E >= 3N/4, or 0 to ceil(9N/16 - E/4) - 1 otherwise.
* With shortening, J(m) for every m >= E.
* With repetition, none.

The reliability sequence Q of Table 5.3.1.2-1 is then read from its most reliable end
(index 1023 downwards). Entries at or above N and pre-frozen entries are skipped, and
the first K entries left are the information positions. For example, AL4 with K = 36
freezes positions 0 to 167 by the low range alone. Bit i of the info mask is set when
u_i carries information.

Rate recovery
-------------

The received sequence e[0..E-1] is the candidate's CCEs in order, so e[108i + j] is
LLR j of the candidate's CCE i. Each LLR is sign-extended to 8 bits, and the recovered
sequence y[0..N-1] depends on the mode:

* Repetition. y starts at zero, and for k = 0, 1, ..., E-1 in that order
  y[k mod N] = sat(y[k mod N] + e[k]).
* Puncturing. y[m] = 0 for m < N - E, and y[m] = e[m - (N - E)] otherwise.
* Shortening. y[m] = e[m] for m < E, and y[m] = +127 otherwise.

The decoder's channel LLRs are ch[J(m)] = y[m] for m = 0..N-1, in natural codeword
order. With DCI inputs a repetition sum is at most 4 x 31 = 124, so only a non-DCI
(K, E) pair can saturate.

Decoding tree
-------------

The decoder walks the polar code tree of depth n in successive-cancellation order. A
node at stage s covers 2^s consecutive bit positions and receives one LLR vector alpha
of length 2^s per active path, and the root receives ch. A node that splits decodes
its left child and then its right child, and with h = 2^(s-1):

* alpha_L[i] = f(alpha[i], alpha[i + h]) for the left child
* alpha_R[i] = g(alpha[i], alpha[i + h], beta_L[i]) for the right child
* beta[i] = beta_L[i] xor beta_R[i] and beta[i + h] = beta_R[i] for the node

Here f(a, b) = sgn(a) sgn(b) min(\|a\|, \|b\|), with sgn(x) = -1 for x < 0 and +1
otherwise, and g(a, b, u) is sat(b + a) for u = 0 and sat(b - a) for u = 1. Every path
computes its own alpha and its own partial sums beta, and paths share nothing but the
channel LLRs.

Node classes
------------

In the plain build every node splits down to single positions (leaves). The fast build
classifies each node top-down from the info mask before splitting it, and takes the
first class that fits:

=======  ===================================  ========
Class    Info mask of the node                Sizes
=======  ===================================  ========
Rate-0   no information position              2 to N/2
Rate-1   every position information           2 to 32
REP      only the last position information   2 to 32
SPC      only the first position frozen       4 to 32
=======  ===================================  ========

Any other node splits, and a node of size 1 is a leaf. The largest fast node, 32, is
the package constant FastNodeMax. The classes apply to the root as well, so at N = 32 a
code with K = 32 is one Rate-1 node.

Path list and forks
-------------------

The list holds up to L = 8 paths in physical slots 0 to 7. A decode starts with one
active path in slot 0 with metric 0, and with the normalization sum at 0.

At a fork every active slot s offers two candidates, numbered 2s + b for the bit value
b of the forked position, with metric satpm(PM_s + cost_s(b)). The candidates are
ranked by metric and then by candidate number, and candidates of inactive slots rank
after every active candidate. The first eight active candidates survive, or all of them
when there are eight or fewer. Survivors are placed into slots as follows:

1. A slot whose two candidates both survive keeps its bit-0 candidate in place.
2. A slot with one surviving candidate keeps that candidate in place.
3. A slot with none becomes free, as do the slots that were inactive.
4. The bit-1 candidates of the slots of step 1 are taken in ascending order of their
   parent slot and placed into the free slots in ascending order.

A path placed into a new slot inherits its parent's partial sums, LLRs, CRC state and
decisions. The list is normalized after every fork.

Normalization subtracts the smallest metric of the active paths from every active
path's metric and adds that amount to the normalization sum, saturating. The best path
therefore has metric 0 after every normalization, and the normalization sum is its
unnormalized metric.

Leaves
------

At a leaf with LLR x per path, a frozen position sets u = 0, adds c(x, 0) to each path's
metric (satpm) and is followed by a normalization. An information position forks with
cost_s(b) = c(x_s, b). Every position is a leaf in the plain build, and in the fast build
only those that no fast node covers.

Fast nodes
----------

Each fast node is decided from its own alpha per path. Its codeword-side decisions beta
are turned into the node's bits u by the polar transform of its size (u = beta G, which
is its own inverse), and u gives the information bits.

Rate-0
   beta = 0. Each path's metric grows by the sum over i of c(alpha[i], 0), then satpm,
   and the list is normalized.

REP
   One fork on the node's information bit b, with cost_s(b) = sum over i of
   c(alpha_s[i], b). beta is b at every position.

Rate-1
   Each path starts from its hard decisions beta[i] = h(alpha[i]). Its positions are
   ordered by (\|alpha[i]\|, i) ascending into q_0, q_1 and so on, and the node forks on
   q_0 to q_(T-1) with T = min(L - 1, size). Fork t forks on position q_t of each path
   with cost_s(b) = c(alpha_s[q_t], b) and sets beta[q_t] = b. Each path uses its own
   order, and a path placed into a new slot keeps its parent's order.

SPC
   Each path starts from its hard decisions. When their parity is odd, beta[q_0] is
   flipped and \|alpha[q_0]\| is added to the metric (satpm). The node then forks on q_1
   to q_(T-1) with T = min(L, size). At fork t the candidate that keeps beta[q_t] costs
   0, and the candidate that flips it also flips beta[q_0], so parity is kept. That
   candidate costs \|alpha[q_t]\| + \|alpha[q_0]\| when beta[q_0] currently equals
   h(alpha[q_0]), and \|alpha[q_t]\| - \|alpha[q_0]\| otherwise. A candidate's bit b is
   the value of beta[q_t] it carries. The parity step needs no normalization of its own,
   because the first fork follows it.

CRC and payload
---------------

Information bit k in decode order (ascending u index) is bit c[Pi_K(k)] of the code's
input c[0..K-1]. Pi_K is the input interleaver of TS 38.212 section 5.3.1.1 for K, which
is the 164-entry pattern of Table 5.3.1.1-1 with the entries below 164 - K removed and
164 - K subtracted from the rest. c[0..A-1] is the payload a, and c[A..K-1] holds the 24
CRC bits. A DCI computes its CRC24C over 24 ones followed by a and scrambles the last 16
CRC bits with the RNTI. A PBCH computes it over a alone, with no ones in front and no
scrambling.

Each path keeps a 24-bit syndrome S, a 9-bit hypothesis mask M and a failed mark. With
col[d] = x^d mod g(x) for the CRC24C generator g, S starts at 0 for every job, and a
decided bit of value 1 at input position p adds col[K - 1 - p] to S (exclusive or). A bit
with p < A is also written into the payload.

Hypotheses 0 to 7 are the RNTI indices and hypothesis 8 is the PBCH. Each has an
expected final syndrome. For h < 8 it is X_h = T_K xor RNTI[h], with the ones term
T_K = col[K] xor col[K+1] xor ... xor col[K+23] and the RNTI in bits 15 to 0 (bits 23 to
16 zero), and for the PBCH it is X_8 = 0. A transmitted DCI codeword with RNTI r thus
ends with S = T_K xor r, and a transmitted PBCH codeword with S = 0. Hypothesis h < 8 is
valid when the job's DCI flag and bit h of the carrier's RNTI_VALID are set, and
hypothesis 8 is valid when the job's PBCH flag is set. M starts as the set of valid
hypotheses.

Bits reach the CRC state in decode order. A leaf or REP fork applies its bit with the
fork. A Rate-1 or SPC node applies its information bits in ascending u order after its
last fork, on the slots as they stand then.

Early termination
-----------------

With early termination built in and enabled (CTRL.ET_ENABLE), a decode ends as
terminated early when one of two stops fires. The distributed-CRC stop fires once every
active path is marked failed, and it is checked after each CRC bit. The metric stop
fires when, after a normalization, the normalization sum exceeds the limit of the step
that the normalization belongs to. A decode that ends early reports no match. With early
termination off, by build or by its control bit, only the final check applies.

Distributed CRC
~~~~~~~~~~~~~~~

Each CRC bit is checked as it is applied. For CRC bit j (input position p = A + j) the
syndrome bit d = 23 - j is final at that point, because the input interleaver places
every CRC bit after all the payload bits it depends on. Every hypothesis h in M whose
X_h[d] differs from S[d] is removed from M, and a path whose M is then empty is marked
failed.

For j < 8, bit d of T_K xor RNTI[h] is T_K[d] for every h, so an unscrambled bit removes
either all RNTI hypotheses or none of them, and it tests the PBCH hypothesis on its own
against 0. A scrambled bit removes the hypotheses that it contradicts. When one event
applies several CRC bits, checking them one by one or together gives the same mask and
mark, because a removed hypothesis stays removed. A job with no valid hypothesis at all
(the DCI flag alone with RNTI_VALID = 0) has its paths marked at the first CRC bit.

A path placed into a new slot inherits its mask and mark. Marks never change metrics,
ranking or survivors, so the list is the same with early termination on and off.

Metric stop
~~~~~~~~~~~

The metric stop follows the growth of the correct path's metric through the code, and
that growth depends on the code rate. A job's stop table is therefore chosen by its
aggregation level and by the class of its payload size. Three class boundaries B1, B2
and B3 (8-bit K values) give four classes, and the class of a job is the number of
boundaries that its K reaches, which is the count of j in {1, 2, 3} with K >= Bj. The
boundaries are meant to be ascending, but the count is defined for any order, and equal
boundaries leave a class empty. The table index is t = 4c + class, where c = log2 AL (0
for AL1 up to 4 for AL16), so there are 20 tables. For example, with the boundaries at
56, 80 and 164, K = 36 to 55 is class 0, K = 56 to 79 (the PBCH among them) class 1,
K = 80 to 163 class 2 and K = 164 class 3.

A table holds sixteen 12-bit entries MSTOP_t[0] to MSTOP_t[15], one for each sixteenth of
the bit positions. The entries are scaled by the job's mean channel magnitude, mean =
(sum over i of \|ch[i]\|) / N over the N rate-recovered LLRs of the root. The limit of
step j is (MSTOP_t[j] x mean) / 16, and the decode stops when the normalization sum is
strictly greater than the limit. Both divisions round down and are shifts (by n and by
4), and the compare is unsigned, with the widths of Number formats.

The level and K are fixed for the whole decode, so the engine copies the sixteen entries
of the job's table when the decode starts and indexes them by step. The tables and
boundaries can only be written while the block is idle, so a job always uses them as
they stood when its decode started.

A normalization belongs to the node whose decision caused it, which is a frozen leaf, the
fork of a leaf, REP, Rate-1 or SPC node, or the pass of a Rate-0 node. A node that
covers positions p to p + 2^s - 1 is in step j = (16 x (p + 2^s - 1)) / N, the sixteenth
that holds its last position. For example, with N = 512 a leaf at position 100 and a
Rate-0 node over positions 64 to 127 are both in step 3. The SPC parity step is not a
normalization and is never checked on its own. The stop only reads the list, so the list
is the same with early termination on and off up to the normalization that ends the
decode.

Final check
-----------

At the end of the code tree every active path that is not marked failed is checked
against the valid hypotheses. RNTI index r < 8 matches path s when hypothesis r is
valid, no lower valid index holds the same RNTI value, and S_s = X_r. The PBCH
hypothesis matches path s when it is valid and S_s = 0. The check does not read M, so
it is the same with early termination on and off.

For every matching hypothesis the winner is the matching path with the lowest metric,
and the lowest slot among equal metrics. Its margin is the lowest metric among all other
active paths, marked or not, minus the winner's metric, or 4095 when the winner is the
only active path. A better path that fails the check can make that difference negative,
and the margin is then 0. Matches are reported with the winner's metric, margin, slot and
payload a, in ascending hypothesis order, so the PBCH match of a job comes after its RNTI
matches. An RNTI match carries kind 0 with its RNTI index and value, and the PBCH match
carries kind 1 with RNTI index and value 0. The result writer drops a match whose margin
is below MARGIN_THRESH.

Threshold reset values
----------------------

MARGIN_THRESH resets to 0. A correct decode has a margin of 0 surprisingly often (226 of
the 3,960 correct decodes at K = 36 with AL2), because another path of the final list
ties the winner's metric, so any threshold above 0 costs far more block errors than it
could save in false alarms. The table gives the block errors of the 4,000 report frames
of each point (Results) with the reset stop tables, from
``python3 -m dv.model.figures --rows build/model/figures_report.pkl --margin-thresh N``.

.. table:: Block errors of 4,000 report frames against MARGIN_THRESH

   ===========================  ==================================
   Point                        MARGIN_THRESH = 0, 1, 2, 4 and 8
   ===========================  ==================================
   K = 36, AL2, -3.60 dB        40 (1.00%), 266, 284, 328, 439
   K = 80, AL4, -3.27 dB        39 (0.97%), 192, 209, 248, 345
   K = 164, AL8, -2.88 dB       40 (1.00%), 175, 192, 234, 319
   PBCH, K = 56, AL8, -7.92 dB  44 (1.10%), 168, 174, 194, 241
   ===========================  ==================================

No noise-only decode of the model gave a match at any threshold, so the false alarms do
not depend on it. At the reset values, 201,000 noise-only decodes with eight random RNTIs
each (noise seeds 800 to 802, shared equally by the three accuracy points) gave no match,
which bounds the rate below 0.15 per 10,000 with 95% confidence. They were a run of
45,000 decodes from ``--alarm-first`` 10,000, the command below with ``--alarm-first`` at
25,000, 35,000, 45,000 and 55,000, and a run of 36,000 decodes from 65,000. The JSON file
holds the reset tables and boundaries.

::

   python3 -m dv.model.figures --alarms 30000 --alarm-first 25000 --tables build/model/figures_report.json

Metric-stop tables
~~~~~~~~~~~~~~~~~~

The class boundaries reset to B1 = 56, B2 = 80 and B3 = 164 (Class boundaries). Each
table was fitted at the smallest K of its class at its level, at the Es/N0 where the
floating-point decoder gives 1% block errors for that code, and raised by the margin
given with it (Fitting a class table). The three accuracy points and the PBCH each start
a class of their own level, so their tables are fitted at the points themselves.

Tables 1, 2, 3 and 7 reset to 4095 in every step, which gives a limit of 256 times the
mean magnitude and never fired in any signal frame of the model runs. Tables 1, 2 and 7
belong to shortened codes of high rate (K = 56 and 80 with AL1, K = 164 with AL2), whose
fitted tables did not fire on noise and so saved no cycles at their own point. Table 3
is never used, because AL1 has no K of 164 (K is at most E = 108).

.. table:: Reset values of the metric-stop tables

   ==========  =======================================  =========================
   t           Level and class, fitted at, margin       MSTOP_t[0] to MSTOP_t[15]
   ==========  =======================================  =========================
   0           AL1 class 0, K = 36 at -0.32 dB, 7/64    104, 104, 104, 104, 151, 151, 192, 245,
                                                        284, 284, 320, 324, 382, 400, 400, 400
   1, 2, 3, 7  AL1 classes 1 to 3, AL2 class 3          4095 in every step
   4           AL2 class 0, K = 36 at -3.60 dB, 6/64    189, 189, 189, 189, 403, 403, 490, 617,
                                                        823, 823, 884, 967, 1059, 1177, 1239, 1243
   5           AL2 class 1, K = 56 at -1.62 dB, 4/64    170, 170, 170, 170, 286, 286, 374, 425,
                                                        595, 595, 680, 742, 782, 838, 863, 863
   6           AL2 class 2, K = 80 at +0.41 dB, 7/64    164, 164, 164, 164, 277, 277, 324, 331,
                                                        380, 448, 497, 519, 565, 583, 583, 583
   8           AL4 class 0, K = 36 at -6.85 dB, 3/64    348, 348, 348, 348, 624, 624, 894, 1248,
                                                        1571, 1571, 1768, 2128, 2407, 2668, 2887, 2954
   9           AL4 class 1, K = 56 at -4.83 dB, 5/64    328, 328, 328, 328, 643, 643, 893, 1299,
                                                        1596, 1596, 1838, 2049, 2260, 2519, 2614, 2614
   10          AL4 class 2, K = 80 at -3.27 dB, 4/64    340, 340, 340, 340, 676, 676, 863, 1012,
                                                        1131, 1301, 1496, 1683, 1870, 2002, 2083, 2113
   11          AL4 class 3, K = 164 at +0.38 dB, 7/64   235, 235, 235, 235, 320, 448, 537, 615,
                                                        721, 806, 941, 977, 1005, 1005, 1023, 1023
   12          AL8 class 0, K = 36 at -9.81 dB, 4/64    593, 593, 593, 593, 904, 904, 1111, 1488,
                                                        1780, 1780, 1972, 2284, 2468, 2754, 3118, 3258
   13          AL8 class 1, K = 56 at -7.92 dB, 3/64    559, 559, 559, 559, 888, 888, 1042, 1352,
                                                        1555, 1555, 1784, 1991, 2220, 2387, 2544, 2613
   14          AL8 class 2, K = 80 at -6.31 dB, 3/64    506, 506, 506, 506, 814, 814, 933, 1193,
                                                        1271, 1438, 1583, 1765, 1871, 1994, 2083, 2128
   15          AL8 class 3, K = 164 at -2.88 dB, 3/64   176, 176, 266, 436, 490, 589, 685, 752,
                                                        828, 918, 1001, 1014, 1079, 1098, 1098, 1098
   16          AL16 class 0, K = 36 at -12.86 dB, 3/64  555, 555, 555, 555, 855, 855, 1052, 1409,
                                                        1696, 1696, 1906, 2159, 2357, 2628, 2890, 2946
   17          AL16 class 1, K = 56 at -10.94 dB, 3/64  555, 555, 555, 555, 845, 845, 1017, 1253,
                                                        1564, 1564, 1703, 1951, 2139, 2278, 2465, 2537
   18          AL16 class 2, K = 80 at -9.49 dB, 4/64   536, 536, 536, 536, 811, 811, 963, 1181,
                                                        1275, 1485, 1623, 1751, 1933, 2057, 2118, 2139
   19          AL16 class 3, K = 164 at -5.87 dB, 6/64  186, 186, 276, 452, 521, 632, 711, 748,
                                                        836, 947, 1031, 1052, 1123, 1127, 1170, 1170
   ==========  =======================================  =========================

A larger K of the same level runs at a higher Es/N0 and collects less metric per unit of
mean magnitude, so a table fitted at the smallest K of its class should hold for the
rest of the class. The entries do fall with K (step 15 of AL8 holds 3,258 at K = 36 and
1,098 at K = 164), and K = 100 with AL4, which no fit used, lost nothing to its class
table (Results). Other payloads inside a class were not run.

Fitting a class table
^^^^^^^^^^^^^^^^^^^^^

A table is fitted on the tuning frames of its point. Every entry starts at the largest
normalization sum that the correctly decoded even frames reach in its step, and frames
are then given up one step at a time, where that saves the most noise-only cycles, until
the point has added 0.1% block errors (4 frames in 4,000) to what the model loses alone,
or less where the model's own losses leave less room below 1.25%. The entries are raised
by the smallest margin, in steps of 1/64 of the entry and at least 3/64, that keeps the
losses on the odd frames within that budget. The final table is fitted in the same way
on all frames, raised by that margin, rounded up and made non-decreasing, and a step
where the normalization sum stayed at 0 in every frame takes the entry of the next step.
We chose the floor of 3/64 on the odd tuning frames (no accuracy point gives up more
than 3 of its 2,000 frames at 3/64, against 5 at 2/64), so the report frames are not
fully held out from this one choice.

The K = 36 points and the accuracy points are those of Operating points, and K = 56
with AL8 (the PBCH code) was fitted on DCI frames at the PBCH point. The other class
starts were searched on the floating-point decoder with
``python3 -m dv.model.gen_operating_points --classes`` (700 frames at each of three
Es/N0 and 2,000 in the final run, or 500 and 1,500 for AL1, AL2 and AL16), so they are
good to about 0.15 dB. They are kept in ``dv/tests/cases/operating_points_classes.txt``,
``operating_points_classes_al2.txt`` and ``operating_points_classes_al1_al16.txt``, and
each file names its command in its first line.

The tuning seeds are used by no report or check run. The K = 36 points, the accuracy
points and K = 56 with AL8 have 4,000 frames and 2,000 noise-only decodes each (signal
seeds 300 to 307, noise 400 to 407), and the other class starts 3,000 frames and 1,500
noise-only decodes each (signal 320 to 325, 340 to 342 and 360 to 364, noise 420 to 425,
440 to 442 and 460 to 464). The tables were fitted by

::

   python3 -m dv.model.figures --set tune --frames 4000 --noise 6000 --no-pbch --out build/model/known \
       --extra-points dv/tests/cases/operating_points_levels.txt dv/tests/cases/operating_points_pbch.txt
   python3 -m dv.model.figures --set tune --seed-offset 20 --frames 3000 --noise 9000 --no-pbch \
       --out build/model/classes --extra-points --points dv/tests/cases/operating_points_classes.txt
   python3 -m dv.model.figures --set tune --seed-offset 40 --frames 3000 --noise 4500 --no-pbch \
       --out build/model/al2 --extra-points --points dv/tests/cases/operating_points_classes_al2.txt
   python3 -m dv.model.figures --set tune --seed-offset 60 --frames 3000 --noise 7500 --no-pbch \
       --out build/model/al1_al16 --extra-points --points dv/tests/cases/operating_points_classes_al1_al16.txt
   python3 -m dv.model.et_study --class-rows build/model/known_tune.pkl build/model/classes_tune.pkl \
       build/model/al2_tune.pkl build/model/al1_al16_tune.pkl --bounds 56,80,164 --cap 0.1 --min-margin 3

Class boundaries
^^^^^^^^^^^^^^^^

For each set of boundaries below, every accuracy point takes the table fitted on the
even tuning frames at the smallest K of its class, raised by the margin of the row. The
block errors are those of the odd frames (2,000 a point, 0.80%, 0.75% and 1.50% without
any stop).

.. table:: Noise-only cycles of the three accuracy points, and block errors on the odd tuning frames

   ======  ============================  ============================  ============================
   Margin  56, 80, 164                   56, 80, 120                   255, 255, 255 (tables by
                                                                       level alone)
   ======  ============================  ============================  ============================
   0       54.7% (1.40%, 1.50%, 1.80%)   69.0% (1.40%, 1.50%, 1.75%)   78.5% (1.40%, 0.85%, 1.50%)
   2/64    60.8% (1.05%, 1.00%, 1.50%)   71.6% (1.05%, 1.00%, 1.65%)   80.0% (1.05%, 0.80%, 1.50%)
   3/64    63.7% (0.90%, 0.90%, 1.50%)   72.9% (0.90%, 0.90%, 1.55%)   80.6% (0.90%, 0.80%, 1.50%)
   4/64    66.7% (0.90%, 0.85%, 1.50%)   74.2% (0.90%, 0.85%, 1.50%)   81.2% (0.90%, 0.80%, 1.50%)
   6/64    72.2% (0.80%, 0.80%, 1.50%)   77.3% (0.80%, 0.80%, 1.50%)   82.6% (0.80%, 0.80%, 1.50%)
   ======  ============================  ============================  ============================

::

   python3 -m dv.model.et_study --class-rows build/model/known_tune.pkl build/model/classes_tune.pkl \
       --choices 56,80,164 56,80,120 80,120,164 255,255,255 --caps 0.1 --margins 0,2,3,4,6

B3 = 164 gives K = 164 with AL8 its own table, because the table fitted at K = 120
hardly ever fires on noise at K = 164 (86.0% against 58.7% at 3/64). B2 = 80 gives the
AL4 point its own table. The boundaries (80, 120, 164) give the same curve as
(56, 80, 164) at the three points, but B1 = 56 gives the PBCH a table of its own, with
which it takes 81.4% of a full decode's cycles on the report frames against 87.7% with
the K = 36 table of AL8.

Choice of the rule
^^^^^^^^^^^^^^^^^^

The metric stop with its 16 scaled steps was chosen over the rule families below
(``make et-study``, on the tuning frames with soft bits at a fixed amplitude of 8
rather than the gain control of the demodulator model). Each family was fitted on the
even frames with 0% to 0.5% added block errors and margins of 0 to 4/64, and the table
gives its lowest noise-only share over the three accuracy points that keeps every point
at or below 1.25% on the odd frames (3,000 a point).

=============================================  =================================
Family                                         Noise-only cycles (block errors
                                               on the odd frames at K = 36, 80
                                               and 164)
=============================================  =================================
Distributed CRC alone                          84.6% (1.10%, 0.83%, 1.20%)
Metric, one table                              76.5% (1.10%, 0.90%, 1.20%)
Metric, per level                              61.7% (1.20%, 0.87%, 1.23%)
Metric unscaled, per level                     84.5% (1.23%, 1.00%, 1.23%)
Frozen ratio (frozen penalty over frozen       83.1% (1.23%, 0.97%, 1.20%)
magnitude), one ratio per level
Metric over frozen magnitude, 16 steps per     75.1% (1.23%, 1.07%, 1.23%)
level
Gap (lowest unmarked metric), 16 steps         84.0% (1.23%, 0.83%, 1.20%)
scaled by mean, one table
Metric and frozen ratio, per level             61.6% (1.20%, 0.87%, 1.23%)
=============================================  =================================

The frozen ratio and the gap barely move the share and would need per-path accumulators
or a masked minimum, where the scaled metric needs no new per-path state. Along its own
curve the metric stop reaches 38.9% only at 2.37%, 1.63% and 1.97% held-out block
errors, so the 40% target takes about twice the allowed losses with this rule.

Results
^^^^^^^

The reset tables were checked on the report frames of ``make model``, whose seeds no
fit used, with 4,000 frames and 4,000 noise-only decodes a point with eight RNTIs each.
K = 100 with AL4 was also run at its own 1% point (-2.08 dB, from
``operating_points_classes.txt``), where no fit was made, with 4,000 frames and 2,000
noise-only decodes from report seeds 107 and 121. POINT.txt below holds its line.

::

   python3 -m dv.model.figures --frames 4000 --noise 12000 --noise-units 6 --workers 2
   python3 -m dv.model.figures --rows build/model/figures_report.pkl
   python3 -m dv.model.figures --points POINT.txt --no-pbch --extra-points --seed-offset 30 \
       --frames 4000 --noise 2000

The cycles are the mean share of a full decode's cycles over the noise-only decodes,
from the model's node account.

=================================  ==================  ==================
Point                              Block errors, no    Noise-only cycles,
                                   metric stop and     no metric stop and
                                   reset tables        reset tables
=================================  ==================  ==================
K = 36, AL2, -3.60 dB              0.97%, 1.00%        76.9%, 73.7%
K = 80, AL4, -3.27 dB              0.97%, 0.97%        90.5%, 70.6%
K = 164, AL8, -2.88 dB             0.97%, 1.00%        86.8%, 54.2%
PBCH, K = 56, AL8, -7.92 dB        1.05%, 1.10%        87.7%, 81.4%
K = 36, AL1, -0.32 dB              1.43%, 1.45%        76.0%, 72.8%
K = 36, AL4, -6.85 dB              1.18%, 1.20%        82.4%, 65.1%
K = 36, AL8, -9.81 dB              0.88%, 0.88%        82.5%, 80.8%
K = 36, AL16, -12.86 dB            1.15%, 1.15%        82.6%, 80.1%
K = 100, AL4, -2.08 dB (no fit)    0.80%, 0.80%        96.2%, 95.3%
=================================  ==================  ==================

Over the noise-only decodes of the three accuracy points the share is 66.1% with the
reset tables against 84.7% without a metric stop (71.0% with the K = 36 points
included), so the 40% target is missed. The limit lies in the rule rather than in the
classes, because even tables fitted at the points themselves with no margin leave 54.7%
(Class boundaries). No noise-only decode gave a match, in 28,000 DCI and 4,000 PBCH
decodes. K = 36 with AL1 stays above 1.25% with or without a stop, because the
floating-point decoder itself loses about 1.3% of the check frames at its Es/N0
(Fixed-point loss at low Es/N0).

CCE-energy pre-screen
~~~~~~~~~~~~~~~~~~~~~

Most candidates of a slot are empty, so the pre-screen retires a job whose CCE energy
is too low before it takes an engine, and early termination still handles candidates
that carry energy but no codeword for us. A job is screened when the energy S of its AL
CCEs is below T x AL, where T is SCREEN_THRESH[t] of the job's stop table t. The energy,
the enable and the status of screened jobs are specified in Hunedoara-SCL Interface
(CCE-energy pre-screen, Entry outcome). For example, an AL4 job with A = 40 (K = 64,
class 1, t = 9, T = 521 at reset) is screened when its four CCEs add up to less than
2,084. An all-zero candidate has S = 0, so at the reset thresholds it is screened in
every class that can hold a candidate.

Each (level, class) is fitted at the point where its stop table was fitted (Fitting a
class table), which is the smallest K of the class at E = 108 x AL and the Es/N0 where
the floating-point decoder gives 1% block errors. A larger payload of the class runs at
a higher Es/N0, which only raises its soft-bit magnitudes, so the threshold holds for
the whole class. AL1 class 3 holds no candidate and its threshold stays 0.

In the demodulator model a soft bit is round(clip(a + 6z, -31, 31)) for a bit 0 and the
same with -a for a bit 1, where z is a standard normal sample, a = 6 x 10^(Es/N0 / 20)
is the signal amplitude and 6 is the noise that the gain control holds. The 108 x AL
magnitudes of a valid candidate are then independent and identically distributed, so
we get the distribution of S exactly by repeated convolution of the magnitude
probabilities, cut a little above the mean because only the lower tail matters. T is
the largest integer with P(S < T x AL) at most 1e-4. Noise-only candidates are the same
model with a = 0, which gives a mean energy of 516.4 per CCE.

.. table:: Reset thresholds and screen rates (make screen-study)

   ==  ===========  ===  =====  ==========  ====  ============  ==========  ============
   t   Level/class  K    E      Es/N0 (dB)  T     Valid         Noise-only  Noise-only
                                                  screened      screened    counted
   ==  ===========  ===  =====  ==========  ====  ============  ==========  ============
   0   AL1, 0       36   108    -0.32       564   9.73e-05      89.20%      3,601
   1   AL1, 1       56   108    +2.20       700   9.69e-05      > 99.99%    4,000
   2   AL1, 2       80   108    +4.77       930   9.83e-05      > 99.99%    4,000
   3   AL1, 3       164  108    no fit      0
   4   AL2, 0       36   216    -3.60       513   9.88e-05      44.95%      1,722
   5   AL2, 1       56   216    -1.62       565   9.76e-05      96.28%      3,866
   6   AL2, 2       80   216    +0.41       647   9.07e-05      > 99.99%    4,000
   7   AL2, 3       164  216    +4.95       1012  9.33e-05      > 99.99%    4,000
   8   AL4, 0       36   432    -6.85       494   9.15e-05      11.56%      454
   9   AL4, 1       56   432    -4.83       521   9.10e-05      59.59%      2,429
   10  AL4, 2       80   432    -3.27       552   8.99e-05      96.84%      3,871
   11  AL4, 3       164  432    +0.38       683   9.37e-05      > 99.99%    4,000
   12  AL8, 0       36   864    -9.81       492   9.46e-05      3.24%       154
   13  AL8, 1       56   864    -7.92       505   8.91e-05      19.52%      787
   14  AL8, 2       80   864    -6.31       522   9.72e-05      66.16%      2,664
   15  AL8, 3       164  864    -2.88       585   8.19e-05      > 99.99%    4,000
   16  AL16, 0      36   1728   -12.86      494   8.86e-05      0.83%       48
   17  AL16, 1      56   1728   -10.94      501   9.23e-05      5.01%       212
   18  AL16, 2      80   1728   -9.49       508   7.11e-05      18.54%      747
   19  AL16, 3      164  1728   -5.87       543   8.34e-05      99.73%      3,991
   ==  ===========  ===  =====  ==========  ====  ============  ==========  ============

The rate at T + 1 is above 1e-4 in every row (1.02e-4 to 1.40e-4). The screen removes
nearly every empty candidate of the high-rate codes, but at the low rates of the large
levels valid and empty candidates differ by only a few percent in energy (529.8 against
516.4 per CCE at AL16 class 0), and the screen removes under 1% of empty candidates.

The computation is checked by counting at a higher rate. For each of the 19 (level,
class) the study takes the largest T that screens at most 5% of valid candidates and
counts 4,000 of them from the model's own chain, which gave 162 to 217 against 162 to 200
expected (3,607 in all against 3,626), each inside its 99% Wilson interval. Of the
noise-only counts of the last column, AL16 class 0 alone falls outside, at 48 (1.20%)
against an interval of 0.830% to 1.73% around the exact 0.827%, and with 38 intervals at
99% one miss is expected in about one run of three. The model tests repeat the check on
3,000 valid candidates of K = 36 at AL2 (T = 574, 4.80%) and 3,000 noise-only candidates
at AL1 (T = 496, 29.4%), and recompute the 20 reset values from the operating-point files.

``make screen-study`` (``python3 -m dv.model.screen_study``) prints the thresholds, the
rates, the curve below and the counted check, and fails when the thresholds differ from
the model's reset values. It takes 161 s on 2 workers, or 2 s for the exact part alone
with ``--candidates 0``. The table gives T and the share of noise-only candidates
screened when the valid screen rate may reach 1e-5, 1e-4 (the reset value), 1e-3 and
1e-2, for the rows that screen at most 99.7% of noise-only candidates at 1e-4.

============  ============  ============  ============  ============
Level/class   1e-5          1e-4          1e-3          1e-2
============  ============  ============  ============  ============
AL1, 0        540, 73.2%    564, 89.2%    592, 97.4%    627, 99.8%
AL2, 0        497, 23.2%    513, 45.0%    531, 70.7%    554, 91.7%
AL2, 1        548, 87.9%    565, 96.3%    584, 99.3%    609, 99.96%
AL4, 0        483, 3.6%     494, 11.6%    506, 29.0%    521, 59.6%
AL4, 1        510, 36.7%    521, 59.6%    534, 82.2%    550, 96.0%
AL4, 2        541, 90.1%    552, 96.8%    565, 99.4%    582, 99.96%
AL8, 0        484, 0.7%     492, 3.2%     500, 10.8%    511, 34.2%
AL8, 1        497, 7.1%     505, 19.5%    514, 42.8%    524, 71.4%
AL8, 2        514, 42.8%    522, 66.2%    531, 86.1%    541, 96.6%
AL16, 0       489, 0.2%     494, 0.8%     500, 4.0%     507, 15.8%
AL16, 1       496, 1.5%     501, 5.0%     507, 15.8%    514, 39.9%
AL16, 2       503, 7.7%     508, 18.5%    514, 39.9%    522, 72.2%
============  ============  ============  ============  ============

These thresholds fit the model's gain control, which holds the noise at 6 soft-bit
units at every Es/N0. A handset derives its own thresholds from its own noise estimate
in the same way and writes them while the block is disabled.

Fixed-point loss at low Es/N0
-----------------------------

Each fixed-point stage (the 6-bit soft bit, the saturating repetition combine, the
8-bit engine LLR, the 12-bit path metric and the fast nodes) was measured by making it
ideal while the others stay as designed, on the check frames that no fit or report run
uses (``--set check``, fast build, early termination off):

::

   python3 -m dv.model.fixed_point_study
   python3 -m dv.model.fixed_point_study --chains candidates --points "K = 36, AL16" \
       "K = 36, AL8" "K = 36, AL2" "K = 36, AL1" "K = 80, AL4" "K = 164, AL8"

With the noise at 10 soft-bit units, only the engine LLR cost frames beyond the spread
of the counts. Widening it alone recovered 35 of the 38 frames that K = 36 with AL16
lost against the floating-point decoder, because at -12.86 dB the engine's limit of 127
stands for an LLR of only 5.8 and a g output on the correct path clips while it is
still weak evidence. We compared three fixes: a gain control that holds the noise at
fewer units, a 9-bit engine LLR, and a repetition sum halved with rounding before it
enters the engine.

.. table:: Block errors of 4,000 check frames

   ==========================  ========================================================
   Chain                       K = 36 with AL16, AL8, AL2 and AL1, K = 80 with AL4,
                               K = 164 with AL8
   ==========================  ========================================================
   Floating-point decoder      36, 39, 30, 46, 33, 40
   Design, noise at 10 units   74, 46, 31, 47, 35, 41
   Noise at 8 units            48, 41, 32, 46, 35, 41
   Noise at 6 units            42, 42, 27, 47, 35, 40
   Noise at 5 units            38, 45, 26, 46, 36, 44
   Noise at 4 units            40, 42, 30, 49, 38, 41
   9-bit engine LLR            39, 45, 31, 47, 35, 41
   Repetition sum halved       37, 44, 31, 47, 35, 41
   ==========================  ========================================================

The demodulator model's gain control therefore holds the noise at 6 soft-bit units
(``FIGURES_NOISE`` in ``candidate.py``), which leaves no point worse than the 10-unit
chain. Noise at 5 units costs frames at K = 164 with AL8 (frames 0 to 7,999 gave 84 and
86 errors at 6 units, 81 and 96 at 5 units, and 72 and 87 for the floating-point
decoder), and the two design changes would alter the bit-exact rate recovery or widen
all 64 PEs and the LLR memories by an eighth. The stop tables, the gate study and every
figure under Measured figures were measured at 6 units, and ``fixed_point_study`` takes
6 units as its design chain, with the chain "noise at 10" giving the design row above.
At AL1 the fixed-point chain loses 154 of 12,000 check frames against 153 for the
floating-point decoder, so what puts K = 36 with AL1 above 1.25% is its Es/N0, which was
found on 10,000 frames.

Measured figures
----------------

``make figures`` measures the accuracy, false-alarm and early-termination targets and the
pre-screen figures on the RTL of the default build. Every register keeps its reset value
except ENABLE, the rings and the interrupt enables, and the testbench first reads
MARGIN_THRESH, MSTOP_BOUNDS, the MSTOP_TABLE and SCREEN_THRESH registers and CTRL back
against the model's reset values. The run is not part of CI.

Operating points
~~~~~~~~~~~~~~~~

The three accuracy points and the PBCH point sit at the Es/N0 where the floating-point
CA-SCL decoder with L = 8 (``dv/model/float_scl.py``) gives about 1% block errors. They
were found by search on that decoder with ``python3 -m dv.model.gen_operating_points``
(``--pbch`` for the PBCH point), which no make target runs, with 20,000 frames in each
final run, and are kept in ``dv/tests/cases/operating_points.txt`` and
``operating_points_pbch.txt``. The search runs and their 95% intervals, and the K = 36
points of the other levels, are listed in Reference model (Operating points). The PBCH
run sits above 1% inside its interval, so that point errs towards the noisy side.

Method
~~~~~~

The frames are built with py3gpp as the model's candidate builder does and are written to the build folder only.

Accuracy and false alarms are counted at the top level (``dv/top/figures``) from the
descriptors that the block writes, so its own rate recovery, RNTI match and margin
decision are in the loop. Each slot holds 64 candidates (32 at AL8) on separate CCE
sets of four carriers, with eight random RNTIs per carrier. A frame counts as right only
when exactly one descriptor is written for its entry, with its kind, the transmitted
RNTI and the payload. Every descriptor written for a noise-only candidate is a false
alarm.

Noise-only decodes write no descriptor, so the early-termination figure comes from the
engine testbench (``dv/unit/engine_figures``). It decodes the same noise-only candidates
once with early termination as after reset and once with it off, and sums the cycles
field of each result. With ``--adaptive`` the run also sets CTRL.AL_ENABLE and reads the
GATE_THRESH registers back at their reset values, so every first pass without a match
escalates. The engine testbench then decodes every candidate once more with the list
on, and the share with the list on is the cycles of both passes, gate decision and
restart included, over those of an L = 8 decode with early termination off.

Every decode is also compared with the reference model (descriptors, status records and
counters at the top level, matches, early flags and final lists in the engine
testbench), and a mismatch fails the run. ``make test`` runs a sample of 100 frames a
point and 500 noise-only decodes through the same testbenches and judges only the match
with the model.

The pre-screen is on by default, as after reset. A valid frame that the screen retires
writes no descriptor, so it counts as a block error, and the report also gives the number of
such frames. The top-level testbench reads the screened bits of every status record, and they
must match the model's verdict for that candidate, which the generator writes into the
frame list. For the cycles with the screen on, each noise-only candidate takes the engine
testbench's cycles with early termination on, or 0 where it was screened, and the sum is
divided by that of the decodes with early termination off. The early-termination figure
judged against 40% stays the one over every candidate, as with the screen off, and the
report prints both. With the screen on, only the noise-only candidates that the screen
lets through are decoded, so the false-alarm lines give their number beside the number of
candidates. ``--screen off`` clears SCREEN_ENABLE and every candidate is decoded. The
candidates do not depend on the setting, so the engine runs, and the early-termination
figure with them, are the same in both.

A point that no fit used is run from its operating-point file with ``--only``, for example
K = 100 with AL4:

::

   python3 scripts/rtl_figures.py --points dv/tests/cases/operating_points_classes.txt \
       --only 100,4 --no-pbch --frames 4000 --noise 4000

The seeds are 10000 + 1000p + c for chunk c of the frames of point p and
20000 + 1000p + c for its noise-only candidates, with chunks of 512. The three DCI
points run 20,000 frames each and share 20,000 noise-only decodes, and the PBCH point
runs 4,000 frames and 20,000 noise-only decodes of its own.

Results on the RTL
~~~~~~~~~~~~~~~~~~

The release figures come from the RTL of commit d7f76a2 with every register at its reset
value, so the pre-screen is on. The run took 3,329 s with two jobs and all 114 chunks
matched the model. K = 100 with AL4, a payload that no table fit used, ran on the same
RTL at its own floating-point 1% point with the second command (464 s).

::

   make figures FIGURES_JOBS=2 FIGURES_ARGS="--frames 4000"
   python3 scripts/rtl_figures.py --points dv/tests/cases/operating_points_classes.txt \
       --only 100,4 --no-pbch --frames 4000 --noise 4000

=====================  ================  ===================  ==============  ===========  ==============  ==========
Point                  Es/N0             Block errors         False alarms    Noise-only   Noise-only      Noise-only
                       (floating-point   (target 1.25%)       (target 2 in    candidates   cycles, early   cycles,
                       decoder)                               20,000), and    screened     termination on  screen and
                                                              decodes run                  over off        early
                                                                                           (target 40%)    termination
                                                                                                           on
=====================  ================  ===================  ==============  ===========  ==============  ==========
K = 36, AL2            -3.60 dB (0.91%)  1.07% (43 of 4,000)  0 (3,623)       45.7%        72.7%           41.2%
K = 80, AL4            -3.27 dB (1.01%)  1.03% (41 of 4,000)  0 (209)         96.9%        70.4%           2.8%
K = 164, AL8           -2.88 dB (0.90%)  0.97% (39 of 4,000)  0 (0)           100.0%       53.8%           0.0%
All three                                                     0 in 20,000                  62.4%           7.4%
PBCH, K = 56, AL8      -7.92 dB (1.14%)  0.95% (38 of 4,000)  0 in 20,000     19.4%        81.0%           67.0%
                                                              (16,128)
K = 100, AL4 (no fit)  -2.08 dB (0.80%)  0.80% (32 of 4,000)  0 in 4,000      96.9%        94.4%           3.0%
                                                              (124)
=====================  ================  ===================  ==============  ===========  ==============  ==========

No valid frame was screened at any point. With the screen on, only the noise-only
candidates that the screen lets through are decoded, so the false-alarm column gives
that number in brackets. The early-termination column is judged against the 40% target
and covers every noise-only candidate decoded as with the screen off. The last column
counts a screened candidate as 0 cycles.

The run of commit 269ee7a, before the pre-screen, gives the screen-off accuracy over
20,000 frames a point: 1.15% (229), 1.08% (217) and 1.12% (225) at the three DCI
points, 0.95% (38 of 4,000) at PBCH, and 0 false alarms in 20,000 DCI and 20,000 PBCH
decodes, every one decoded by an engine. Its early-termination shares are those above.

In the release run every block error is a frame with no descriptor. The run of commit
269ee7a also reported 2, 1 and 1 wrong DCIs for a frame at the three DCI points. Every noise-only decode
ended early. The cycle ratio of the mix is the sum of the three points' noise-only
cycles with early termination over the same sum without it, so K = 164 weighs most. The
engine testbench's own count from ``load_done`` to the done beat gives 73.1%, 70.5%,
54.0%, 62.6% and 81.1%.

The early-termination target is missed on the RTL by about as much as on the model
(Metric-stop tables, Results). Decodes end early only late in the code, because a table
that is safe for the smallest payload of its class must leave room for the correct
path's growth there. At K = 100 the decodes ended after 540 of 572 cycles on average,
because the AL4 table of class 2 was fitted at K = 80 and leaves far more room than
K = 100 needs.

Results on the RTL with the adaptive list
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The full set ran with ``--adaptive`` (Method) on the RTL of commit c62b725, which also
predates the pre-screen and whose decodes the later commits leave unchanged, with 4,000 frames at each point, 20,000
noise-only DCI decodes shared by the three DCI points and 20,000 PBCH decodes. It took
5,293 s with three jobs, no chunk was cut by ``--stop-after``, and all 114 chunks
matched the model. The list-off cycle shares are from the same candidates.

::

   make figures FIGURES_ARGS="--adaptive --frames 4000 --stop-after 9000"

.. table:: Accuracy, false alarms and noise-only cycles with the list on

   ======================  ===================  ============  =============  =========  ===========
   Point                   Block errors         False alarms  Noise-only     Frames     Mean cycles
                           (target 1.25%)       (target 2     cycles, list   that       of a frame
                                                in 20,000)    on and off     escalated
                                                              (target 40%
                                                              over the DCI
                                                              points)
   ======================  ===================  ============  =============  =========  ===========
   K = 36, AL2 (N = 256)   1.07% (43 of 4,000)  0 of 6,667    116.6%, 72.7%  260        171.0
   K = 80, AL4 (N = 512)   1.03% (41 of 4,000)  0 of 6,667    107.5%, 70.4%  326        334.2
   K = 164, AL8 (N = 512)  0.97% (39 of 4,000)  0 of 6,666    80.1%, 53.8%   278        458.7
   PBCH, K = 56, AL8       0.92% (37 of 4,000)  0 of 20,000   124.6%, 81.0%  331        262.1
   ======================  ===================  ============  =============  =========  ===========

.. table:: Mean and largest cycles of a pass (budget 450 for L = 2 and 800 for L = 8 at N = 512)

   ======================  ===========  ===========  ===========  ===========
   Point                   L = 2 pass,  L = 2 pass,  L = 8 pass,  L = 8 pass,
                           frames       noise-only   frames that  noise-only
                                        decodes      escalated    decodes
   ======================  ===========  ===========  ===========  ===========
   K = 36, AL2 (N = 256)   155.6, 160   106.2, 160   236.9, 245   178.4, 245
   K = 80, AL4 (N = 512)   291.0, 297   197.7, 297   529.3, 536   377.5, 536
   K = 164, AL8 (N = 512)  404.6, 410   207.1, 410   778.4, 791   425.8, 791
   PBCH, K = 56, AL8       228.4, 233   179.7, 233   407.7, 415   336.3, 415
   ======================  ===========  ===========  ===========  ===========

The accuracy and false-alarm targets hold with the list on. Over the three DCI points
the noise-only decodes take 95.1% of a full decode's cycles with the list on, against
62.4% with it off. Every noise-only decode escalated, and its second pass, although it
always ended early, costs about as much as the whole decode with the list off. An L = 8
decode without early termination takes 244, 535, 790 and 414 cycles on these codes.

Results on the model with the adaptive list
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``--adaptive``, ``make model`` decodes the report frames and noise-only candidates
of the list-off run (Metric-stop tables, Results) through both passes of the adaptive
list, with the reset stop tables, the gate at its reset entries and MARGIN_THRESH at 0.
The run below used 4,000 frames and 4,000 noise-only decodes at every point, on commit
b1771e9, and took 311 s on two workers.

::

   make model MODEL_ARGS="--adaptive --frames 4000 --noise 12000 --workers 2"

The cycle shares are the mean of the noise-only decodes' cycles over those of a full
L = 8 decode with early termination off, both from the model's node account (248, 534,
793 and 416 cycles at the first four points). With the list on they include both passes
and the 8-cycle gate and restart allowance. The list-off columns come from the list-off
run on the same commit and frames, which gives the figures of Metric-stop tables, Results
again (``python3 -m dv.model.figures --frames 4000 --noise 12000 --workers 2``, 851 s).

.. table:: Model figures with the list on, 4,000 frames and 4,000 noise-only decodes a point

   =======================  =============  =============  ============  ===========  =============
   Point                    Block errors,  Block errors,  False alarms  Frames that  Noise-only
                            list on        list off                     escalated    cycles, list
                                                                                     on and off
   =======================  =============  =============  ============  ===========  =============
   K = 36, AL2              1.00% (40)     1.00% (40)     0             6.7% (269)   120.3%, 73.7%
   K = 80, AL4              0.97% (39)     0.97% (39)     0             7.5% (298)   110.1%, 70.6%
   K = 164, AL8             1.00% (40)     1.00% (40)     0             7.0% (279)   82.5%, 54.2%
   PBCH, K = 56, AL8        1.10% (44)     1.10% (44)     0             7.8% (313)   128.1%, 81.4%
   K = 36, AL1              1.45% (58)     1.45% (58)     0             7.5% (298)   122.3%, 72.8%
   K = 36, AL4              1.20% (48)     1.20% (48)     0             7.4% (295)   101.6%, 65.1%
   K = 36, AL8              0.88% (35)     0.88% (35)     0             6.5% (258)   124.4%, 80.8%
   K = 36, AL16             1.10% (44)     1.15% (46)     0             6.8% (271)   123.5%, 80.1%
   =======================  =============  =============  ============  ===========  =============

Every noise-only decode escalated, as the reset gate lets every first pass without a
match through, and none gave a false alarm. Over the three DCI points the noise-only
decodes take 104.3% of a full decode with the list on and 66.1% with it off. Every frame
lost with the list on had escalated, and its second pass is the list-off decode itself, so
the list costs no frame. At K = 36 with AL16 the first pass finds two frames that the
list-off decode loses.

A longer run on the same commit decoded 20,000 frames and 20,000 noise-only decodes at each
of the first four points, of which the first 4,000 are those above with the same results.
It took 1,811 s on two workers of a loaded machine.

::

   make model MODEL_ARGS="--adaptive --frames 20000 --noise 60000 --extra-points --workers 2 \
       --out build/model/large"

It gave 0.98% (196), 0.97% (195), 1.12% (224) and 1.00% (199) block errors, escalated
6.9%, 8.0%, 7.3% and 7.8% of the frames and gave no false alarm in 60,000 DCI and 20,000
PBCH decodes. Every noise-only decode escalated again, and no cycle share moved by more
than 0.2 points.

The RTL run above drew its frames from seeds of its own, so the two runs share no frame
and agree only as statistics. At the first four points the model loses 40, 39, 40 and
44 frames against 43, 41, 39 and 37 on the RTL, and escalates 269, 298, 279 and 313
frames against 260, 326, 278 and 331. No difference exceeds 1.2 standard deviations of
the difference of two binomial counts. The noise-only shares with the list off agree
within one point (62.8% against 62.4% over the DCI points, summed as the RTL figure is,
which weighs K = 164 most), but with the list on the model lies 2.4 to 3.7 points above
the RTL (97.8% against 95.1%). The node account was fitted on L = 8 decodes and puts a
full L = 2 pass 3% to 7% above the engine (165, 313, 441 and 244 cycles against the RTL's
largest 160, 297, 410 and 233), and the 8-cycle allowance adds to every escalated job.

Adaptive list
-------------

With the adaptive list built in and enabled (CTRL.AL_ENABLE), a job is first decoded with
a list of 2. Most jobs that carry a codeword at a useful Es/N0 are found by that short
pass, and only the others are decoded again with the full list of 8. Each pass follows
every rule above with L taken as the pass's list size. The model is
``dv/model/adaptive.py`` together with the list-size input of ``dv/model/decoder.py``
(``decode(job, list_size=2)``).

A pass with a list of L
~~~~~~~~~~~~~~~~~~~~~~~

Only slots 0 to L - 1 take part. The pass starts with one active path in slot 0, and a
fork keeps the best L of the candidates of the active slots under the ranking of Path
list and forks. The bit-1 candidates of slots with both candidates surviving go to the
free slots among 0 to L - 1 in ascending order. A Rate-1 node forks on T = min(L - 1,
size) positions and an SPC node on q_1 to q_(T-1) with T = min(L, size) after its parity
step, so at L = 2 every Rate-1, SPC and REP node forks exactly once.

For example, with all LLRs zero the four candidates of a full list of 2 are equal at
every fork. Candidates 0 and 1, both children of slot 0, then survive, so slot 0 keeps
its bit-0 child and slot 1 is refilled from slot 0 with the bit-1 child at every fork.

Each pass starts from the job's channel LLRs with a clean list, normalization sum and
CRC state (syndromes, hypothesis masks and marks). The distributed-CRC marks and the
metric stop act in each pass, and both passes use the table that the job copied at the
start of its decode. The final check and the margin are taken over the pass's own
active paths, so in a full list of 2 the margin is the other path's metric minus the
winner's.

Passes of a job
~~~~~~~~~~~~~~~

At the start of its decode a job latches the early-termination enable, the adaptive-list
enable and MARGIN_THRESH. With the adaptive list disabled the job is one pass with
L = 8. With it enabled:

1. The first pass runs with L = 2.
2. When it reports a match with a margin at or above MARGIN_THRESH, the job is done, and
   its matches at or above the threshold are its result.
3. Otherwise the escalation gate decides from the first pass. If it escalates, a second
   pass with L = 8 decodes the same channel LLRs and its result stands, with
   MARGIN_THRESH applied as usual. If it does not, the job ends with the first pass's
   outcome, not detected or terminated early.

Escalation gate
~~~~~~~~~~~~~~~

The engine escalates a first pass that has no match at or above MARGIN_THRESH when the
gate entry of the job's table (GATE_THRESH[t]) is 4095, or when 16 x U <= entry x mean,
compared as integers. U is the unnormalized metric of the best path where the first
pass ended. The list is normalized after every fork and frozen step, so U is the
normalization sum, and mean is the job's mean channel magnitude of the metric stop.
Entry 4095 is an explicit bypass that escalates every such first pass, even with a mean
of 0. For entries up to 4094 the compare is exactly U <= (entry x mean) >> 4, and with a
mean of 0 only a first pass with U = 0 escalates. For example, entry 1,168 with a mean
of 5 gives 16 x U <= 5,840, so the job escalates up to U = 365 and is held back from
U = 366 on. The gate reads the first pass where it ended, so after a distributed-CRC
stop it compares the metric reached there, and it works with early termination off as
well.

==============================  =====  =====================================================
Field                           Reset  Meaning
==============================  =====  =====================================================
CTRL.AL_ENABLE                  0      Every job is one pass with L = 8.
GATE_THRESH[t], t = 0 to 19     4095   Bypass. A first pass without a match always escalates.
==============================  =====  =====================================================

The model holds these as ``AL_ENABLE_RESET`` and ``GATE_ENTRIES_RESET`` in
``dv/model/adaptive.py`` and the rule as ``gate_rule(entry)``. We compared the rule with
"always" (every first pass without a match), "no metric stop" (unless the metric stop
ended the first pass) and "both" (both conditions). The study ran with the stop tables,
boundaries and MARGIN_THRESH at reset and the L = 2 pass counted with the PE sharing of
Cycle budget at N = 512. At each of the three accuracy points and the PBCH point (tables
4, 10, 15 and 13) it used 4,000 tuning frames and 3,000 noise-only decodes with eight
random RNTIs (signal seeds 310 to 313, noise 410 to 413). Every pass that a stop ended
was decoded again with early termination off, so each gate is evaluated for both
settings. The metric and combined gates take at each point the smallest entry that
loses no even frame beyond "always", and the odd frames are held out of every fit.

::

   python3 -m dv.model.adaptive_study gate --frames 4000 --noise 3000 --workers 3 \
       --save build/gate_rows.pkl
   python3 -m dv.model.adaptive_study gate --rows build/gate_rows.pkl --summary

.. table:: Early termination on, 4,000 frames and 3,000 noise-only decodes a point

   =======================  ==================================  ===============================  ========
   Gate                     Block errors (odd frames) at        Noise-only cycles, both passes   DCI
                            K = 36, K = 80, K = 164 and PBCH    over L = 8 without early         average
                                                                termination, same order
   =======================  ==================================  ===============================  ========
   adaptive list off        39, 38, 42, 43                      73.7%, 70.8%, 54.3%, 81.1%       66.3%
   always (the reset gate)  39 (18), 38 (17), 42 (21), 43 (19)  120.2%, 110.3%, 82.9%, 127.5%    104.5%
   no metric stop           39 (18), 69 (33), 84 (43), 53 (23)  111.5%, 93.3%, 38.2%, 114.4%     81.0%
   metric                   40 (19), 38 (17), 43 (22), 43 (19)  112.8%, 110.2%, 82.8%, 126.3%    101.9%
   both                     40 (19), 69 (33), 84 (43), 53 (23)  108.6%, 93.3%, 38.2%, 114.4%     80.0%
   =======================  ==================================  ===============================  ========

The list of 2 alone finds about 92.5% of the frames, so everything rests on telling the
weak frames from noise after the first pass, and no gate does. The stop condition loses
frames because the stop tables were fitted on decodes with a list of 8, and the metric
of the weak frames overlaps that of the noise. With early termination off "always" takes
162.1% and the fitted metric gate 140.6% over the DCI points. The best gates that only
keep the even frames within 1.25% take 98.0% with early termination on and 123.9% with
it off, still more than with the list off.

We therefore chose the metric rule with every entry at 4095, where it escalates exactly
as "always" does, and left the list disabled at reset. Fitted entries save at most 7.4
points of noise-only cycles with early termination on, cost a frame at some points and
move with Es/N0 (1,168, 2,144, 1,136 and 2,592 at the points, 864, 2,032, 736 and 2,480
at 1 dB above them). At 1 dB above the points (``--offset 1.0``, 1,000 frames and 500
noise-only decodes a point) a frame takes 56% to 68% of its cycles with the list on, so
software can enable it where more than 41% to 60% of the candidates carry a codeword,
and fit its own entries with ``--curve``.

False alarms at the reset gate were counted on 20,000 DCI decodes with eight random
RNTIs each and 6,666 PBCH decodes (noise seeds 900 to 903), with early termination on
and off, and with the list on and off (the list off counted as the L = 8 pass alone). No
pass gave a match, so each of the four settings gave 0 false alarms. The one-sided 95%
Clopper-Pearson bound of 1.5 per 10,000 (4.5 for the PBCH) does not show the target of 1
per 10,000, which would take about 30,000 decodes without a match.

::

   python3 -m dv.model.adaptive_study alarms --noise 20000 --workers 3 --save build/alarm_rows.pkl

Cycle budget at N = 512
~~~~~~~~~~~~~~~~~~~~~~~

An L = 2 pass may take at most 450 cycles at N = 512, including the gate decision and
the restart, and an L = 8 pass at most 800. With these limits 64 decodes fit the slot
even when every job escalates and early termination is off, counting a lead-in of about
808 cycles before engine 1's first decode, 32 escalated jobs on each engine and about 50
cycles for the last write. ``python3 -m dv.model.adaptive_study budget`` counts both
passes on the frozen sets of every DCI K from 36 to 164 at the three levels of N = 512
(387 codes) and checks its counts against the decoder's own node account. Each row is
the worst of the three levels for its K, and the slot bound is 808 + 32 x job + 50.

==============  ===========  ===========  =============  ==========
K               L = 2 pass   L = 8 pass   Escalated job  Slot bound
==============  ===========  ===========  =============  ==========
36              199          328          527            17,731
68              278          466          744            24,672
100             339          568          907            29,876
140             426          738          1,163          38,078
163             442          784          1,226          40,073
164 (E = 864)   449          793          1,241          40,574
==============  ===========  ===========  =============  ==========

The worst L = 2 pass is 449 cycles (448.5) at K = 164, with each live path on four
slots' PEs for every f and g pass. Sharing only on passes of at least 32 LLRs a path
gives 466 cycles and puts 6 codes (K = 163 and 164) over the budget, and no sharing
gives 592 cycles with 183 codes over, so the engine shares on every pass. The cycles
come from the weights of ``dv/model/cycles.py``, fitted to the fast-build engine bench
with L = 8 (within 2.4%), with 8 cycles for the gate decision and restart. The RTL
engine keeps both passes within their limits (Hunedoara-SCL Architecture, Passes of a
job).

The estimate assumes that the event queue of ``hnd_crc`` never stalls the engine, which
does not hold in the worst case. At L = 2 a Rate-1 or SPC node sends its bits after one
fork instead of seven, and the queue search of ``python3 -m dv.model.adaptive_study
queue`` fills all 8 entries at K = 35 and 37 and 7 entries at 21 other values of K,
where at L = 8 it stays at 5. The search takes any node sequence rather than real frozen
sets, so the stall cycles of real decodes are not known. A full queue only makes the
engine wait and changes no decision.

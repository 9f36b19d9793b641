Hunedoara-SCL Decoder
=====================

This document defines the decoding algorithm of Hunedoara-SCL bit for bit. A model
written from it gives the same decisions, metrics, payloads, matches and margins as
the RTL in every build. Where a rule below names a build option, it applies only to
builds with that option. The soft-bit stream, registers and records are defined in
the interface specification (Hunedoara-SCL Interface).

A job is one (CCE set, payload size) pair. It is described by the carrier, the
aggregation level AL, the store address of its first CCE and the payload size A. We
use K = A + 24 for the code's information length and E = 108 x AL for its rate-matched
length. A job also carries a DCI flag and a PBCH flag, which say whether PDCCH
entries, PBCH entries or both name it. The PBCH code of TS 38.212 section 7.1 (A =
32, K = 56, E = 864) is the code of a DCI with A = 32 at AL8, so everything up to
the CRC is the same for both, and only the checks below depend on the flags.

Number formats
--------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
     - Range
   * - Input LLR (stream)
     - 6-bit two's complement
     - -31 to 31 (the code -32 is read as -31)
   * - Engine LLR
     - 8-bit two's complement
     - -127 to 127
   * - Path metric
     - 12-bit unsigned
     - 0 to 4095, saturating
   * - Normalization sum
     - 16-bit unsigned
     - 0 to 65535, saturating

A positive LLR favours bit 0. The hard decision of an LLR x is h(x) = 1 when x < 0,
else 0. The cost of deciding bit u against x is c(x, u) = \|x\| when u differs from
h(x), else 0. In particular a zero LLR costs nothing either way.

``sat(v)`` clips v to -127..127, and ``satpm(v)`` clips v to 0..4095.

Code construction
-----------------

The mother code length N = 2^n follows TS 38.212 section 5.3.1.2 with n_max = 9 and
n_min = 5:

* n1 = ceil(log2 E) - 1 when E <= (9/8) x 2^(ceil(log2 E) - 1) and 16K < 9E, else
  n1 = ceil(log2 E)
* n2 = ceil(log2 (8K))
* n = max(min(n1, n2, 9), 5)

The rate-matching mode is repetition when E >= N, puncturing when 16K <= 7E, and
shortening otherwise. Every ratio test is evaluated as a cross-multiplied integer
compare, so no rounding is involved. For the DCI grid, AL1 gives N = 128, AL2 gives
N = 256 and AL4 to AL16 give N = 512. AL1 punctures for K <= 47 and shortens above,
AL2 punctures for K <= 94, AL4 always punctures, and AL8 and AL16 repeat.

The sub-block interleaver of TS 38.212 section 5.4.1.1 maps output position m to
J(m) = P(floor(32m / N)) x (N / 32) + (m mod N/32), with P the 32-entry pattern of
Table 5.4.1.1-1.

The frozen set follows TS 38.212 section 5.3.1.2 for DCI (no parity-check bits). A
set of pre-frozen positions is built first:

* puncturing: J(m) for every m < N - E, and also the positions 0 to
  ceil(3N/4 - E/2) - 1 when E >= 3N/4, or 0 to ceil(9N/16 - E/4) - 1 otherwise;
* shortening: J(m) for every m >= E;
* repetition: none.

The reliability sequence Q of Table 5.3.1.2-1 is then read from its most reliable end
(index 1023 downwards). Entries at or above N and pre-frozen entries are skipped, and
the first K remaining entries are the information positions. For AL4 with K = 36 the
low range alone freezes positions 0 to 167. The info mask has bit i set when u_i
carries information.

Rate recovery
-------------

The received sequence e[0..E-1] is the candidate's CCEs in order: e[108i + j] is LLR j
of the candidate's CCE i. Each input LLR is sign-extended to 8 bits. The recovered
sequence y[0..N-1] is:

* repetition: y starts at zero and, for k = 0, 1, ..., E-1 in that order,
  y[k mod N] = sat(y[k mod N] + e[k]);
* puncturing: y[m] = 0 for m < N - E and y[m] = e[m - (N - E)] otherwise;
* shortening: y[m] = e[m] for m < E and y[m] = +127 otherwise.

The channel LLRs of the decoder are ch[J(m)] = y[m] for m = 0..N-1, so ch is in natural
codeword order. With DCI inputs the repetition sum never exceeds 4 x 31 = 124, so
saturation is only reachable with a non-DCI (K, E) pair.

Decoding tree
-------------

The decoder walks the polar code tree of depth n in successive-cancellation order. A
node at stage s covers 2^s consecutive bit positions and receives one LLR vector
alpha of length 2^s per active path. The root gets ch. A node that is split computes
its left child's LLRs, decodes the left child, computes its right child's LLRs from the
left child's partial sums, decodes the right child, and combines:

* left: alpha_L[i] = f(alpha[i], alpha[i + h]) with h = 2^(s-1)
* right: alpha_R[i] = g(alpha[i], alpha[i + h], beta_L[i])
* combine: beta[i] = beta_L[i] xor beta_R[i] and beta[i + h] = beta_R[i]

with f(a, b) = sgn(a) sgn(b) min(\|a\|, \|b\|), where sgn(x) = -1 for x < 0 and +1
otherwise, and g(a, b, u) = sat(b + a) for u = 0 and sat(b - a) for u = 1. Partial sums
beta are kept per path. Paths share nothing but the channel LLRs, and every path
computes its own alpha and beta.

Node classes
------------

In the plain build every node splits down to single bit positions (leaves). The fast
build classifies each node top-down from the info mask before it is split, taking the
first class that fits:

.. list-table::
   :header-rows: 1

   * - Class
     - Info mask of the node
     - Sizes
   * - Rate-0
     - no information position
     - 2 to N/2
   * - Rate-1
     - every position information
     - 2 to 32
   * - REP
     - only the last position information
     - 2 to 32
   * - SPC
     - only the first position frozen
     - 4 to 32

Any other node splits, and a node of size 1 is a leaf. The maximum fast-node size 32
is the package constant FastNodeMax.

Path list and forks
-------------------

The list holds up to L = 8 paths in physical slots 0 to 7. A decode starts with one
active path in slot 0 with metric 0, and the normalization sum at 0.

A fork gives every active slot s two candidates, numbered 2s + b for the bit value b
of the forked position, with metric satpm(PM_s + cost_s(b)). The candidates are
ranked by metric and then by candidate number, and candidates of inactive slots rank
after every active candidate. The first eight active candidates survive (all of them
when there are eight or fewer). Survivors are placed into slots as follows:

1. A slot with both candidates surviving keeps its bit-0 candidate in place.
2. A slot with one surviving candidate keeps that candidate in place.
3. A slot with none becomes free, as do the slots that were inactive.
4. The bit-1 candidates of slots with both surviving are taken in ascending order of
   their parent slot and placed into the free slots in ascending order.

A path placed into a new slot inherits its parent's partial sums, LLRs, CRC state and
decisions. After every fork the list is normalized.

Normalization subtracts the smallest metric of the active paths from every active
path's metric and adds that amount to the normalization sum (saturating). So the best
path always has metric 0 after a normalization, and the normalization sum is the best
path's unnormalized metric.

Leaves (plain build, and leaves of the fast build)
--------------------------------------------------

At a leaf with LLR x per path:

* a frozen position sets u = 0, adds c(x, 0) to each path's metric (satpm), and is
  followed by a normalization;
* an information position forks with cost_s(b) = c(x_s, b).

Fast nodes
----------

Each fast node is decided from its own alpha per path. Its codeword-side decisions
beta are converted to the node's bits u by the polar transform of its size (u = beta
G, which is its own inverse), and u gives the information bits.

Rate-0
   beta = 0. Each path's metric grows by the sum over i of c(alpha[i], 0), then
   satpm, and the list is normalized.

REP
   One fork on the node's information bit b with cost_s(b) = sum over i of
   c(alpha_s[i], b). beta is b at every position.

Rate-1
   Each path starts from its hard decisions beta[i] = h(alpha[i]). Its positions are
   ordered by (\|alpha[i]\|, i) ascending into q_0, q_1, and so on, and the node forks
   on q_0 to q_(T-1) with T = min(L - 1, size). Fork t forks on position q_t of each
   path with cost_s(b) = c(alpha_s[q_t], b), and sets beta[q_t] = b. Each path uses
   its own order, and a path that was placed into a new slot keeps its parent's order.

SPC
   Each path starts from its hard decisions. When their parity is odd, beta[q_0] is
   flipped and \|alpha[q_0]\| is added to the metric (satpm). The node then forks on
   q_1 to q_(T-1) with T = min(L, size). At fork t the candidate that keeps beta[q_t]
   costs 0, and the candidate that flips it also flips beta[q_0], so parity is kept.
   It costs \|alpha[q_t]\| + \|alpha[q_0]\| when beta[q_0] currently equals
   h(alpha[q_0]), and \|alpha[q_t]\| - \|alpha[q_0]\| otherwise. The candidate's bit b
   is the value of beta[q_t] it carries. The parity step needs no normalization of
   its own, because the first fork follows it.

CRC and payload
---------------

Information bit k in decode order (ascending u index) is bit c[Pi_K(k)] of the
code's input c[0..K-1], where Pi_K is the input interleaver of TS 38.212 section
5.3.1.1 for K (the 164-entry pattern of Table 5.3.1.1-1 with entries below 164 - K
removed and 164 - K subtracted from the rest). c[0..A-1] is the payload a and
c[A..K-1] the 24 CRC bits. A DCI computes its CRC24C over 24 ones followed by a and
scrambles the last 16 CRC bits with the RNTI. A PBCH computes it over a alone, with
no ones in front and no scrambling.

Each path keeps a 24-bit syndrome S, a 9-bit hypothesis mask M and a failed mark.
With col[d] = x^d mod g(x) for the CRC24C generator g, S starts at 0 for every
job, and a decided bit of value 1 at input position p adds col[K - 1 - p] to S
(exclusive or). The bit is written into the payload when p < A.

There are nine hypotheses. Hypothesis h = 0 to 7 is RNTI index h, and h = 8 is the
PBCH. Each has an expected final syndrome:

* X_h = T_K xor RNTI[h] for h < 8, with the ones term T_K = col[K] xor col[K+1] xor
  ... xor col[K+23] and the RNTI in bits 15 to 0 (bits 23 to 16 zero);
* X_8 = 0.

A transmitted DCI codeword with RNTI r ends with S = T_K xor r, and a transmitted
PBCH codeword ends with S = 0. Hypothesis h < 8 is valid when the job's DCI flag
and bit h of the carrier's RNTI_VALID are set, and h = 8 is valid when the job's
PBCH flag is set. M starts as the set of valid hypotheses.

In the early-termination build with early termination enabled, each CRC bit is checked
as it is applied. For CRC bit j (input position p = A + j) the syndrome bit d = 23 - j
is final at that point, because the input interleaver places every CRC bit after all
payload bits it depends on. Every hypothesis h in M with X_h[d] different from S[d]
is removed from M. After the check a path whose M is empty is marked failed. For j <
8 bit d of T_K xor RNTI[h] is T_K[d] for every h, so an unscrambled bit removes
either all RNTI hypotheses or none of them, and the PBCH hypothesis on its own
(against 0). A scrambled bit removes the hypotheses it contradicts. A job with no
valid hypothesis at all (DCI flag alone and RNTI_VALID = 0) has its paths marked at
the first CRC bit. A path placed into a new slot inherits its mask and mark. Marks
never change metrics, ranking or survivors, so the list is the same with early
termination on and off.

When one event applies several CRC bits, checking them one by one or together
gives the same mask and mark, because a hypothesis once removed stays removed.

Bits reach the CRC state in decode order. A leaf or REP fork applies its bit with the
fork. A Rate-1 or SPC node applies its information bits in ascending u order after
its last fork, on the slots as they stand then.

Early termination
-----------------

With early termination built in and enabled, a decode ends as terminated early:

* when every active path is marked failed, checked after each CRC bit; or
* by the metric stop, when after a normalization the normalization sum exceeds the
  limit of the step that the normalization belongs to.

The metric stop follows the growth of the correct path's metric through the code.
How fast that metric grows depends on the code rate, so a job's table is chosen by its
aggregation level and by the class of its payload size. Three class boundaries B1, B2
and B3 (8-bit K values) split the payload sizes into four classes. The class of a job is
the number of boundaries that its K reaches, which is the count of j in {1, 2, 3} with
K >= Bj. The boundaries are meant to be ascending, but the count is defined for any order,
and equal boundaries leave a class empty. The table index is t = 4c + class, where c =
log2 AL (0 for AL1 up to 4 for AL16), so there are 20 tables.

.. list-table::
   :header-rows: 1

   * - Boundaries (B1, B2, B3)
     - K
     - Class
   * - 56, 80, 164
     - 36 to 55
     - 0
   * - 56, 80, 164
     - 56 to 79 (the PBCH, K = 56, among them)
     - 1
   * - 56, 80, 164
     - 80 to 163
     - 2
   * - 56, 80, 164
     - 164
     - 3
   * - 80, 56, 164 (out of order)
     - 56 to 79
     - 1, since K >= 56 holds and K >= 80 does not

A table holds sixteen 12-bit entries MSTOP_t[0] to MSTOP_t[15], one for each sixteenth of
the bit positions. The entries are scaled by the job's mean channel magnitude mean =
(sum over i of \|ch[i]\|) / N, taken over the N rate-recovered LLRs of the root. The limit
of step j is (MSTOP_t[j] x mean) / 16, and the decode stops when the normalization sum is
strictly greater than the limit. Both divisions round down, and both are shifts (by n and
by 4). The compare is unsigned.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Width
     - Range
   * - mean
     - 7 bits
     - 0 to 127
   * - MSTOP_t[j] x mean
     - 19 bits
     - 0 to 520,065
   * - Limit (product / 16)
     - 15 bits
     - 0 to 32,504
   * - Normalization sum
     - 16 bits
     - 0 to 65,535

The level and K are fixed for the whole decode, so the engine takes the sixteen entries
of the job's table when the decode starts and indexes them by step. The tables and
boundaries can only be written while the block is idle, so a job always uses them as
they stood when its decode started. Everything else about the stop (the steps, the check
after every normalization, the scaling) is the same for every table.

A normalization belongs to the node whose decision caused it: a frozen leaf, the
fork of a leaf, REP, Rate-1 or SPC node, or the pass of a Rate-0 node. A node that
covers positions p to p + 2^s - 1 is in step j = (16 x (p + 2^s - 1)) / N, the
sixteenth that holds its last position. For example, with N = 512 a leaf at
position 100 and a Rate-0 node over positions 64 to 127 are both in step 3. The
SPC parity step is not a normalization and is never checked by itself.

The stop only reads the list, so the list is the same with early termination on
and off up to the normalization that ends the decode. A decode that ends early
reports no match. With early termination off, by build or by its control bit, only
the final check applies.

Final check
-----------

At the end of the code tree every active path that is not marked failed is checked
against the valid hypotheses. RNTI index r < 8 matches path s when hypothesis r is
valid, no lower valid index holds the same RNTI value, and S_s = X_r. The PBCH
hypothesis matches path s when it is valid and S_s = 0. The check does not read M,
so it is the same with early termination on and off. For every matching hypothesis
the winner is the matching path with the lowest metric, and the lowest slot among
equal metrics. Its margin is the lowest metric among all other active
paths, marked or not, minus the winner's metric, or 4095 when the winner is the only
active path. A better path that fails the check can make that difference negative,
and the margin is then 0. A match is reported with the winner's metric, margin, slot
and payload a, in ascending hypothesis order, so the PBCH match of a job comes
after its RNTI matches. An RNTI match carries kind 0 with its RNTI index and value,
and the PBCH match carries kind 1 with RNTI index and value 0.

The result writer drops a match whose margin is below MARGIN_THRESH.

Threshold reset values
----------------------

MARGIN_THRESH resets to 0. The result writer drops a match whose margin is below it, and
a correct decode has a margin of 0 surprisingly often (226 of the 3,960 correct decodes
at K = 36 with AL2), because another path of the final list ties the winner's metric. So
any threshold above 0 costs far more block errors than it could save in false alarms.
The table gives the block errors of 4,000 report frames with the reset stop tables
against the threshold, on the frames of the gain run below (``python3 -m
dv.model.figures --rows build/model/figures_report.pkl --margin-thresh N``).

.. list-table:: Block errors of 4,000 report frames against MARGIN_THRESH
   :header-rows: 1

   * - Point
     - 0
     - 1
     - 2
     - 4
     - 8
   * - K = 36, AL2, -3.60 dB
     - 40 (1.00%)
     - 266
     - 284
     - 328
     - 439
   * - K = 80, AL4, -3.27 dB
     - 39 (0.97%)
     - 192
     - 209
     - 248
     - 345
   * - K = 164, AL8, -2.88 dB
     - 40 (1.00%)
     - 175
     - 192
     - 234
     - 319
   * - PBCH, K = 56, AL8, -7.92 dB
     - 44 (1.10%)
     - 168
     - 174
     - 194
     - 241

No noise-only decode of the model gave a match at any threshold, so the false alarms
do not depend on it. We counted them with the reset tables and the gain control at 6
units, over noise-only decodes with eight random RNTIs each, shared equally by the three
accuracy points, from seeds that no other run uses (noise 800 to 802):

::

   python3 -m dv.model.figures --alarms 45000 --alarm-first 10000 --tables build/model/figures_report.json
   python3 -m dv.model.figures --alarms 30000 --alarm-first 25000 --tables build/model/figures_report.json

where the JSON file, written by the run of Results below, holds the reset tables and
boundaries. Runs of 45,000 decodes from 10,000, of 30,000 decodes from 25,000, 35,000,
45,000 and 55,000, and of 36,000 decodes from 65,000 gave 201,000 decodes in all, and
none gave a match. Another 30,000
(from 0) ran with a table of K = 164 with AL8 raised by 1/64 instead of 3/64 and gave
none either, as did the 28,000 DCI and 4,000 PBCH noise-only decodes of the report
frames. With no event the rate cannot be measured, only bounded: 201,000 decodes
without a match put it below 0.15 per 10,000 with 95% confidence, against the
target of 1 per 10,000. Note that the RTL counted 2 false alarms in 20,000 noise-only
decodes of ``make figures`` with the tables of release 1.1.

Metric-stop tables
~~~~~~~~~~~~~~~~~~

The class boundaries reset to B1 = 56, B2 = 80 and B3 = 164. Each accuracy point and
the PBCH then begins a class of its own level, and each of their tables is fitted at
that point. Every other table was fitted in the same way at the smallest K of its class.
Three fitted tables saved no noise-only cycles at their own point, those of K = 56 and
K = 80 with AL1 and of K = 164 with AL2, and these reset to 4095 in every step, which
gives a limit of 256 times the mean magnitude and never fired in any signal frame of the
model runs. These three are shortened codes of high rate, and their fitted tables did not
fire on noise. AL1 has no K of 164 (K is at most E = 108), so its class 3 is
never used and resets to 4095 as well.

.. list-table::
   :header-rows: 1

   * - Table t
     - Level, class
     - Steps 0 to 3
     - Steps 4 to 7
     - Steps 8 to 11
     - Steps 12 to 15
   * - 0
     - AL1, 0
     - 104, 104, 104, 104
     - 151, 151, 192, 245
     - 284, 284, 320, 324
     - 382, 400, 400, 400
   * - 1
     - AL1, 1
     - 4095 in every step
     -
     -
     -
   * - 2
     - AL1, 2
     - 4095 in every step
     -
     -
     -
   * - 3
     - AL1, 3
     - 4095 in every step
     -
     -
     -
   * - 4
     - AL2, 0
     - 189, 189, 189, 189
     - 403, 403, 490, 617
     - 823, 823, 884, 967
     - 1059, 1177, 1239, 1243
   * - 5
     - AL2, 1
     - 170, 170, 170, 170
     - 286, 286, 374, 425
     - 595, 595, 680, 742
     - 782, 838, 863, 863
   * - 6
     - AL2, 2
     - 164, 164, 164, 164
     - 277, 277, 324, 331
     - 380, 448, 497, 519
     - 565, 583, 583, 583
   * - 7
     - AL2, 3
     - 4095 in every step
     -
     -
     -
   * - 8
     - AL4, 0
     - 348, 348, 348, 348
     - 624, 624, 894, 1248
     - 1571, 1571, 1768, 2128
     - 2407, 2668, 2887, 2954
   * - 9
     - AL4, 1
     - 328, 328, 328, 328
     - 643, 643, 893, 1299
     - 1596, 1596, 1838, 2049
     - 2260, 2519, 2614, 2614
   * - 10
     - AL4, 2
     - 340, 340, 340, 340
     - 676, 676, 863, 1012
     - 1131, 1301, 1496, 1683
     - 1870, 2002, 2083, 2113
   * - 11
     - AL4, 3
     - 235, 235, 235, 235
     - 320, 448, 537, 615
     - 721, 806, 941, 977
     - 1005, 1005, 1023, 1023
   * - 12
     - AL8, 0
     - 593, 593, 593, 593
     - 904, 904, 1111, 1488
     - 1780, 1780, 1972, 2284
     - 2468, 2754, 3118, 3258
   * - 13
     - AL8, 1
     - 559, 559, 559, 559
     - 888, 888, 1042, 1352
     - 1555, 1555, 1784, 1991
     - 2220, 2387, 2544, 2613
   * - 14
     - AL8, 2
     - 506, 506, 506, 506
     - 814, 814, 933, 1193
     - 1271, 1438, 1583, 1765
     - 1871, 1994, 2083, 2128
   * - 15
     - AL8, 3
     - 176, 176, 266, 436
     - 490, 589, 685, 752
     - 828, 918, 1001, 1014
     - 1079, 1098, 1098, 1098
   * - 16
     - AL16, 0
     - 555, 555, 555, 555
     - 855, 855, 1052, 1409
     - 1696, 1696, 1906, 2159
     - 2357, 2628, 2890, 2946
   * - 17
     - AL16, 1
     - 555, 555, 555, 555
     - 845, 845, 1017, 1253
     - 1564, 1564, 1703, 1951
     - 2139, 2278, 2465, 2537
   * - 18
     - AL16, 2
     - 536, 536, 536, 536
     - 811, 811, 963, 1181
     - 1275, 1485, 1623, 1751
     - 1933, 2057, 2118, 2139
   * - 19
     - AL16, 3
     - 186, 186, 276, 452
     - 521, 632, 711, 748
     - 836, 947, 1031, 1052
     - 1123, 1127, 1170, 1170

A fitted table should be safe for every payload of its class at or above that payload's
own operating point, because a larger K at the same level runs at a higher Es/N0 and
collects less metric per unit of mean magnitude. The fitted tables of each level do fall
with K (step 15 of AL8 holds 3,258 at K = 36, 2,613 at K = 56, 2,128 at K = 80 and
1,098 at K = 164). We checked this at one payload that no fit used, K = 100 with AL4,
which lost nothing to the table of its class (see Results below). Other payloads inside
a class were not run.

Fitting a class table
~~~~~~~~~~~~~~~~~~~~~

A table is fitted at the smallest K of its class, at the Es/N0 where the floating-point
CA-SCL decoder (L = 8) gives 1% block errors for that (K, E). The points of K = 36 and of
the accuracy points are those of the operating-point files in ``dv/tests/cases``. The
class starts were searched with fewer frames, 700 at each of three Es/N0 and 2,000 in the
final run (500 and 1,500 for AL1, AL2 and AL16):

::

   python3 -m dv.model.gen_operating_points --classes --only 56,4 80,8 120,8 164,4 100,4 120,4 \
       --search-frames 700 --final-frames 2000
   python3 -m dv.model.gen_operating_points --classes --only 56,2 80,2 164,2 \
       --search-frames 500 --final-frames 1500 --out dv/tests/cases/operating_points_classes_al2.txt
   python3 -m dv.model.gen_operating_points --classes --only 56,16 80,16 164,16 56,1 80,1 \
       --search-frames 500 --final-frames 1500 --out dv/tests/cases/operating_points_classes_al1_al16.txt

The starting Es/N0 of each search came from Eb/N0 = 0.717 + 1.648 K/E + 0.028 log2 K
dB, a fit to the seven older points that lands within 0.15 dB of each of them. It was
about 1 dB low for the two codes of the highest rate (K = 164 with AL2 and K = 80 with
AL1), whose final runs were refined once.

.. list-table::
   :header-rows: 1

   * - Point
     - Es/N0
     - Floating-point decoder, final run
     - Use
   * - K = 56, AL4 (E = 432)
     - -4.83 dB
     - 0.85% of 2,000
     - AL4 class 1
   * - K = 164, AL4 (E = 432)
     - +0.38 dB
     - 0.95% of 2,000
     - AL4 class 3
   * - K = 80, AL8 (E = 864)
     - -6.31 dB
     - 0.75% of 2,000
     - AL8 class 2
   * - K = 56, AL8 (E = 864)
     - -7.92 dB
     - 1.14% of 20,000 (PBCH point)
     - AL8 class 1
   * - K = 120, AL4 (E = 432)
     - -1.25 dB
     - 1.20% of 2,000
     - boundary curves only
   * - K = 120, AL8 (E = 864)
     - -4.47 dB
     - 1.55% of 2,000, refined once and still above 1%
     - boundary curves only
   * - K = 100, AL4 (E = 432)
     - -2.08 dB
     - 0.80% of 2,000
     - check, used by no fit
   * - K = 56, AL2 (E = 216)
     - -1.62 dB
     - 0.80% of 1,500
     - AL2 class 1
   * - K = 80, AL2 (E = 216)
     - +0.41 dB
     - 1.07% of 1,500
     - AL2 class 2
   * - K = 164, AL2 (E = 216)
     - +4.95 dB
     - 0.73% of 1,500
     - AL2 class 3 (not used, see above)
   * - K = 56, AL16 (E = 1728)
     - -10.94 dB
     - 1.33% of 1,500
     - AL16 class 1
   * - K = 80, AL16 (E = 1728)
     - -9.49 dB
     - 1.47% of 1,500
     - AL16 class 2
   * - K = 164, AL16 (E = 1728)
     - -5.87 dB
     - 0.67% of 1,500
     - AL16 class 3
   * - K = 56, AL1 (E = 108)
     - +2.20 dB
     - 1.20% of 1,500
     - AL1 class 1
   * - K = 80, AL1 (E = 108)
     - +4.77 dB
     - 0.67% of 1,500
     - AL1 class 2

The DCI of K = 56 with AL8 is the PBCH code, so we fitted it on DCI frames at the PBCH
point. The 95% intervals of the runs of 1,500 and 2,000 frames span about a factor of
two, so these points are good to about 0.15 dB. The point of K = 120 with AL8 lies low, so its table
is looser than a table fitted at its true 1% point.

We fit on the even frames first. Every entry starts at the largest value that the
correctly decoded frames reach in its step, and frames are then given up one step at a
time where that saves the most noise-only cycles, within the point's budget. A point may
add at most 0.1% block errors (4 frames in 4,000) to what the model loses alone on its
tuning frames, and never more than separates that from 1.25%. The entries are then
raised by the smallest margin, in 1/64 of the entry and at least 3/64, that keeps the
losses on the odd frames within the budget. The final table is fitted in the same way on
all frames with the same budget, raised by that margin, rounded up and made
non-decreasing. A step where the normalization sum stayed at 0 in every frame takes the
entry of the next step, because other payload sizes of the class do collect metric
there. Release 1.1 fitted its tables in the same way, but without the cap and the floor
on the margin. The first fit, without the floor on the margin, chose 1/64 for K = 164 with AL8,
which lost 9 of the 4,000 report frames there. The floor was chosen on the odd tuning
frames (Class boundaries below). At 3/64 no point gives up more than 3 of its 2,000 odd
frames (2, 3 and none), against 5 at 2/64. The report frames are therefore not fully
held out from this one choice.

The tuning frames come from seeds that no report or check run uses. The points of K =
36, the three accuracy points and K = 56 with AL8 have 4,000 frames and 2,000 noise-only
decodes each (signal seeds 300 to 307, noise 400 to 407), and the class starts 3,000
frames and 1,500 noise-only decodes each (signal 320 to 325, 340 to 342 and 360 to 364,
noise 420 to 425, 440 to 442 and 460 to 464), all with the gain control at 6 units:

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

.. list-table::
   :header-rows: 1

   * - Table
     - Fitted at
     - Model on the tuning frames
     - May add
     - Margin
     - Noise-only cycles at the point
   * - 0
     - K = 36, AL1
     - 1.02% (41 of 4,000)
     - 0.10%
     - 7/64
     - 73.5%
   * - 1 (4095 at reset)
     - K = 56, AL1
     - 1.30% (39 of 3,000)
     - 0.00%
     - 6/64
     - 71.8%
   * - 2 (4095 at reset)
     - K = 80, AL1
     - 0.83% (25 of 3,000)
     - 0.10%
     - 3/64
     - 76.9%
   * - 4
     - K = 36, AL2
     - 0.97% (39 of 4,000)
     - 0.10%
     - 6/64
     - 73.7%
   * - 5
     - K = 56, AL2
     - 1.10% (33 of 3,000)
     - 0.10%
     - 4/64
     - 71.5%
   * - 6
     - K = 80, AL2
     - 0.70% (21 of 3,000)
     - 0.10%
     - 7/64
     - 74.2%
   * - 7 (4095 at reset)
     - K = 164, AL2
     - 0.77% (23 of 3,000)
     - 0.10%
     - 12/64
     - 77.0%
   * - 8
     - K = 36, AL4
     - 1.20% (48 of 4,000)
     - 0.05%
     - 3/64
     - 65.1%
   * - 9
     - K = 56, AL4
     - 1.23% (37 of 3,000)
     - 0.02%
     - 5/64
     - 80.8%
   * - 10
     - K = 80, AL4
     - 1.12% (45 of 4,000)
     - 0.10%
     - 4/64
     - 69.1%
   * - 11
     - K = 164, AL4
     - 1.10% (33 of 3,000)
     - 0.10%
     - 7/64
     - 61.5%
   * - 12
     - K = 36, AL8
     - 1.20% (48 of 4,000)
     - 0.05%
     - 4/64
     - 81.1%
   * - 13
     - K = 56, AL8
     - 0.90% (36 of 4,000)
     - 0.10%
     - 3/64
     - 81.2%
   * - 14
     - K = 80, AL8
     - 1.03% (31 of 3,000)
     - 0.10%
     - 3/64
     - 77.6%
   * - 15
     - K = 164, AL8
     - 1.18% (47 of 4,000)
     - 0.08%
     - 3/64
     - 54.2%
   * - 16
     - K = 36, AL16
     - 0.95% (38 of 4,000)
     - 0.10%
     - 3/64
     - 80.1%
   * - 17
     - K = 56, AL16
     - 0.90% (27 of 3,000)
     - 0.10%
     - 3/64
     - 79.4%
   * - 18
     - K = 80, AL16
     - 1.60% (48 of 3,000)
     - 0.00%
     - 4/64
     - 85.9%
   * - 19
     - K = 164, AL16
     - 0.67% (20 of 3,000)
     - 0.10%
     - 6/64
     - 56.6%

Class boundaries
~~~~~~~~~~~~~~~~

The boundaries were chosen from the curves below. For each set of boundaries, every
accuracy point takes the table fitted at the smallest K of its class. The tables were
fitted on the even tuning frames with at most 0.1% added, raised by the margin of the
row, and checked on the odd frames (2,000 a point). The cycles are over all 2,000
noise-only decodes of each point. Without any stop the odd frames give 0.80%, 0.75%
and 1.50% block errors.

.. list-table:: Noise-only cycles of the three accuracy points, and block errors on the odd tuning frames
   :header-rows: 1

   * - Margin
     - 56, 80, 164
     - 56, 80, 120
     - 255, 255, 255 (tables by level alone)
   * - 0
     - 54.7% (1.40%, 1.50%, 1.80%)
     - 69.0% (1.40%, 1.50%, 1.75%)
     - 78.5% (1.40%, 0.85%, 1.50%)
   * - 2/64
     - 60.8% (1.05%, 1.00%, 1.50%)
     - 71.6% (1.05%, 1.00%, 1.65%)
     - 80.0% (1.05%, 0.80%, 1.50%)
   * - 3/64
     - 63.7% (0.90%, 0.90%, 1.50%)
     - 72.9% (0.90%, 0.90%, 1.55%)
     - 80.6% (0.90%, 0.80%, 1.50%)
   * - 4/64
     - 66.7% (0.90%, 0.85%, 1.50%)
     - 74.2% (0.90%, 0.85%, 1.50%)
     - 81.2% (0.90%, 0.80%, 1.50%)
   * - 6/64
     - 72.2% (0.80%, 0.80%, 1.50%)
     - 77.3% (0.80%, 0.80%, 1.50%)
     - 82.6% (0.80%, 0.80%, 1.50%)

::

   python3 -m dv.model.et_study --class-rows build/model/known_tune.pkl build/model/classes_tune.pkl \
       --choices 56,80,164 56,80,120 80,120,164 255,255,255 --caps 0.1 --margins 0,2,3,4,6

B3 = 164 gives K = 164 with AL8 its own table. The table fitted at K = 120 hardly ever
fires on noise at K = 164 (86.0% against 58.7% at 3/64), so B3 = 120 gives up most of
what the classes gain. B2 = 80 gives the AL4 point its own table, and with B2 = 120 it
would fall back to the table of K = 56. The boundaries (80, 120, 164) give the same
curve at the three points as (56, 80, 164), since none of them lies between 56 and 80,
but B1 = 56 gives the PBCH its own table. On the report frames the PBCH takes 81.4% of
a full decode's cycles with the K = 56 table and 87.7% with the K = 36 table of AL8,
which it would use with B1 = 80. The cost is that K from 81 to 163 shares the table of
K = 80, which saves little at the upper end of that range (K = 100 with AL4 below).

Results
~~~~~~~

The reset tables were checked on the report frames of ``make model`` with the gain
control at 6 units (4,000 frames and 4,000 noise-only decodes a point, the run of Gain
control at 6 units below, evaluated again with ``--rows``), whose seeds no fit used,
and on K = 100 with AL4 at its own 1% point, which no fit used, with 4,000 frames and
2,000 noise-only decodes from report seeds 107 and 121:

::

   python3 -m dv.model.figures --rows build/model/figures_report.pkl
   python3 -m dv.model.figures --points POINT.txt --no-pbch --extra-points --seed-offset 30 \
       --frames 4000 --noise 2000

where POINT.txt holds the line of K = 100 with AL4 of ``operating_points_classes.txt``.
The cycles are the mean share of a full decode's cycles over the noise-only decodes with
eight RNTIs each, from the model's node account.

.. list-table::
   :header-rows: 1

   * - Point
     - Block errors: no metric stop, tables of release 1.1, reset tables
     - Noise-only cycles: no metric stop, tables of release 1.1, reset tables
   * - K = 36, AL2, -3.60 dB
     - 0.97%, 1.35%, 1.00%
     - 76.9%, 62.6%, 73.7%
   * - K = 80, AL4, -3.27 dB
     - 0.97%, 0.97%, 0.97%
     - 90.5%, 90.5%, 70.6%
   * - K = 164, AL8, -2.88 dB
     - 0.97%, 0.97%, 1.00%
     - 86.8%, 86.8%, 54.2%
   * - PBCH, K = 56, AL8, -7.92 dB
     - 1.05%, 1.05%, 1.10%
     - 87.7%, 87.7%, 81.4%
   * - K = 36, AL1, -0.32 dB
     - 1.43%, 1.43%, 1.45%
     - 76.0%, 76.0%, 72.8%
   * - K = 36, AL4, -6.85 dB
     - 1.18%, 1.18%, 1.20%
     - 82.4%, 82.4%, 65.1%
   * - K = 36, AL8, -9.81 dB
     - 0.88%, 0.88%, 0.88%
     - 82.5%, 82.5%, 80.8%
   * - K = 36, AL16, -12.86 dB
     - 1.15%, 1.15%, 1.15%
     - 82.6%, 82.6%, 80.1%
   * - K = 100, AL4, -2.08 dB (no fit)
     - 0.80%, 0.80%, 0.80%
     - 96.2%, 96.2%, 95.3%

Over the noise-only decodes of the three accuracy points the share is 66.1% with the
reset tables, against 80.0% with the tables of release 1.1 and 84.7% without any metric
stop, so the 40% target is still missed. With the K = 36 points included it is 71.0%.
Note that the AL2 table of release 1.1, which was fitted at the fixed amplitude of 8,
loses 1.35% at K = 36 with AL2 at 6 units, so it could not have stayed. No noise-only
decode gave a match.

The gain is limited by the rule, not by the classes. Each accuracy point now has a table
fitted at itself, and even with no margin the curves above stay at 54.7% over the mix,
with up to 1.8% block errors on the odd frames. The comparison of rule families found
that 40% takes about twice the allowed block errors.
K = 36 with AL1 stays above 1.25% with or without a stop, because its Es/N0 was found on
10,000 frames and the floating-point decoder itself loses about 1.3% of the check frames
there (Fixed-point loss at low Es/N0).

Choice of the rule
~~~~~~~~~~~~~~~~~~

For release 1.1 we compared the rule families below on the tuning frames of that time
(``make et-study``, at the fixed soft-bit amplitude of 8), and the metric stop with its
16 scaled steps is still the rule. Every
rule is checked after each normalization, next to the distributed-CRC stop, with the
marks as they stand at that normalization. A combination stops when any of its members would. Each family
was fitted both with one set of thresholds per level and with one set for every level.

.. list-table::
   :header-rows: 1

   * - Family
     - Statistic
     - Thresholds
   * - Metric
     - Normalization sum against (entry x mean) / 16
     - 16 steps
   * - Metric, unscaled
     - Normalization sum against the entry
     - 16 steps
   * - Frozen ratio
     - The best path's penalty summed over its frozen decisions (frozen leaves and
       Rate-0 nodes), against the summed LLR magnitude of the same decisions
     - One ratio from a magnitude of 256 on, or 16 steps from 128 on
   * - Metric over frozen magnitude
     - Normalization sum against the same magnitude
     - One ratio from 256 on, or 16 steps from 128 on
   * - Gap
     - Lowest metric among the paths that the distributed CRC has not marked
     - One threshold, or 16 steps raw or scaled by mean

Every family was fitted as above on the even frames, with 0% to 0.5% added block
errors and margins of 0 to 4/64, and checked on the odd frames (3,000 a point) and on
all 3,000 noise-only decodes of each point. The table gives the lowest mean share of a
full decode's cycles over the noise-only decodes of all three points for which every
point stays at or below 1.25% on the odd frames. The odd frames therefore pick the row
of each family, so their block errors below are not held out from that choice. Note
that the odd frames give 1.10%, 0.83% and 1.20% without any stop, so K = 164 with AL8
had little room in this check.

.. list-table::
   :header-rows: 1

   * - Family
     - Block errors on the odd frames (K = 36, 80, 164)
     - Noise-only cycles (K = 36, 80, 164)
     - All noise-only decodes
   * - Distributed CRC alone
     - 1.10%, 0.83%, 1.20%
     - 76.8%, 90.2%, 86.7%
     - 84.6%
   * - Metric, one table
     - 1.10%, 0.90%, 1.20%
     - 76.8%, 70.3%, 82.3%
     - 76.5%
   * - Metric, per level
     - 1.20%, 0.87%, 1.23%
     - 70.4%, 68.7%, 46.0%
     - 61.7%
   * - Metric unscaled, per level
     - 1.23%, 1.00%, 1.23%
     - 76.8%, 90.1%, 86.7%
     - 84.5%
   * - Frozen ratio, one ratio per level
     - 1.23%, 0.97%, 1.20%
     - 75.2%, 87.4%, 86.7%
     - 83.1%
   * - Frozen ratio, 16 steps per level
     - 1.10%, 0.90%, 1.23%
     - 76.8%, 89.6%, 86.7%
     - 84.4%
   * - Metric over frozen magnitude, 16 steps per level
     - 1.23%, 1.07%, 1.23%
     - 74.0%, 66.9%, 84.3%
     - 75.1%
   * - Gap, 16 steps scaled by mean, one table
     - 1.23%, 0.83%, 1.20%
     - 75.6%, 89.8%, 86.7%
     - 84.0%
   * - Metric and frozen ratio, per level
     - 1.20%, 0.87%, 1.23%
     - 70.2%, 68.7%, 46.0%
     - 61.6%

The gap rules with a table per level, and every combination with a gap rule per level,
had no fit within 1.25% at every point. No noise-only decode gave a match in any of
these runs. The metric per level is the clear choice. The frozen ratio and the gap
barely move the share, and adding them to the metric gains nothing.

The per-level tables are also the cheapest change in the RTL. They need no new per-path
state, adder or compare, only 64 more 12-bit entries (768 flops) in 32 more registers,
and a 3-bit level field with the job to pick the table. The frozen ratio would have
needed two 16-bit accumulators per path (256 flops) that follow the slot moves of every
fork, a magnitude sum next to the Rate-0 penalty sum, and a small multiplier for the
compare. The gap would have needed a masked minimum over the eight metrics.

On noise the frozen ratio does sit near one half, with a median of 0.50, 0.50 and
0.48 at the last normalization of step 9 for K = 36, 80 and 164. At these SNRs the
correct path's ratio is spread too widely to be told apart, though. Its median there
is 0.35, 0.43 and 0.31, and one frame in ten is above 0.45, 0.50 and 0.39. The gap can
only act once CRC bits arrive, and the input interleaver places them in steps 11 to 15
at all three points, where most of the cycles are already spent.

The per-level metric table trades cycles for block errors along the following curve
(held-out frames, the same fit).

.. list-table::
   :header-rows: 1

   * - Added on the even frames, margin
     - Held-out block errors (K = 36, 80, 164)
     - All noise-only decodes
   * - 0%, 4/64
     - 1.17%, 0.83%, 1.23%
     - 72.1%
   * - 0.3%, 4/64
     - 1.20%, 0.87%, 1.23%
     - 61.7%
   * - 0.1%, 2/64
     - 1.30%, 0.97%, 1.23%
     - 57.6%
   * - 0%, 0
     - 1.53%, 1.10%, 1.33%
     - 54.0%
   * - 0.5%, 0
     - 2.37%, 1.63%, 1.97%
     - 38.9%

So the 40% target needs about twice the allowed block errors with this rule. Even a
table at the largest value that 3,000 correct frames reach in each step, with no frame
given up, leaves K = 36 at 63% and K = 80 at 64% of a full decode.

Tables by level alone
~~~~~~~~~~~~~~~~~~~~~

Release 1.1 had one table per aggregation level, and only the AL2 table, fitted at K = 36
with AL2, stopped at reset. Its model figures (report frames at 10 units) were 83.6% of
a full decode's cycles over the noise-only decodes of the three accuracy points, at
1.00%, 0.85% and 0.95% block errors. Tables fitted at the accuracy points themselves
(K = 80 for AL4, K = 164 for AL8) reached 53.1% but were unsafe for smaller payloads of
their level. At K = 36 with AL4 (-6.8 dB) the AL4 table cut 898 of the 990 frames the
model decoded correctly, and at K = 56 with AL8 (-8.0 dB) the AL8 table cut all 1,149.
Tables fitted at K = 36 for every level were safe but saved nothing at K = 80 and K =
164, because a table loose enough for K = 36 almost never fires on noise at a larger K
of the same level (step 15 of the K = 36 tables of AL4 and AL8 held 2,801 and 2,836,
where the tables fitted at K = 80 and K = 164 held 1,917 and 1,045). They also lost more
than 1.25% at K = 36 itself (61 of 4,000 report frames with AL4). That is why the tables
are now chosen by payload class as well as by level.

Fixed-point loss at low Es/N0
-----------------------------

The soft bits reach the engine through a chain of fixed-point stages, and any of them
can cost block errors against the floating-point decoder. We measured each one by
making it ideal while the others stay as designed, and decoding the same frames again:

::

   python3 -m dv.model.fixed_point_study
   python3 -m dv.model.fixed_point_study --chains candidates --points "K = 36, AL16" \
       "K = 36, AL8" "K = 36, AL2" "K = 36, AL1" "K = 80, AL4" "K = 164, AL8"

The study draws exactly the frames of the check set (``python3 -m dv.model.figures
--set check``, which the fit and the report run never use), runs the floating-point
decoder on them, and decodes them with the fast build and early termination off. The
design chain gives the same block errors as the figures run on these frames.

.. list-table::
   :header-rows: 1

   * - Stage
     - Design
     - Ideal version
   * - Soft-bit resolution
     - step of 1, noise at 10 units
     - step of 1/64, with every limit below scaled by 64
   * - Soft-bit clip
     - 31
     - none
   * - Repetition combining
     - saturates at 127
     - no limit
   * - Engine LLR (g function)
     - saturates at 127
     - no limit
   * - Path metric
     - saturates at 4095
     - no limit
   * - Node classes
     - fast build
     - plain build (every node split to leaves)

.. list-table:: Block errors of 4,000 check frames
   :header-rows: 1

   * - Chain
     - K = 36, AL16, -12.86 dB
     - K = 36, AL8, -9.81 dB
     - K = 36, AL2, -3.60 dB
     - K = 36, AL1, -0.32 dB
   * - Floating-point decoder
     - 36
     - 39
     - 30
     - 46
   * - Design
     - 74
     - 46
     - 31
     - 47
   * - Fine soft bits
     - 72
     - 43
     - 29
     - 47
   * - No soft-bit clip
     - 74
     - not run
     - 31
     - 47
   * - No combine saturation
     - 74
     - not run
     - 31
     - 47
   * - Wide engine LLR
     - 39
     - 45
     - 31
     - 47
   * - Wide path metric
     - 74
     - not run
     - 31
     - 47
   * - Plain build
     - 290
     - 113
     - 29
     - 47
   * - Every stage ideal
     - 36
     - not run
     - 30
     - 46

At AL16 only the engine LLR matters. Widening it alone recovers 35 of the 38 frames that
AL16 loses, and the fully ideal chain loses exactly as many frames as the floating-point
decoder. No combine sum saturates with DCI inputs, and the soft-bit resolution and clip
and the path metric move at most three frames at any point. At AL1 and AL2 the model
stays close to the floating-point decoder. Over 12,000 check frames (the 4,000 above and
frames 4,000 to 11,999, run with the design, fine soft bits and the wide engine LLR
alone) it loses 154 against 153 at AL1 and 109 against 104 at AL2. The fine soft bits
give 104 at AL2 and the wide engine LLR 109, so the little that AL2 loses is soft-bit
resolution, and it is within the counts. At AL1 the floating-point decoder itself loses
153 of those 12,000 frames, so what puts that point above 1.25% is its Es/N0, which was
found on 10,000 frames, and not the fixed-point chain.

The reason is the gain control of the demodulator model (Hunedoara-SCL Design Review,
case M2). It holds the noise at 10 soft-bit units at every Es/N0, so one soft-bit unit
stands for an LLR of 1/(5 sqrt(N0)), and the engine's limit of 127 for an LLR of
127/(5 sqrt(N0)). That is 24.5 at -0.32 dB and 16.8 at -3.60 dB, but only 8.2 at
-9.81 dB and 5.8 at -12.86 dB. At AL8 the wide engine LLR still gains just one frame,
so the limit starts to cost between those two values. The 7 frames that K = 36 with
AL8 loses against the floating-point decoder (10 frames that only the floating-point
decoder gets right, 3 the other way round) are not explained by any single stage, and
they are within the counts. At AL16 a combined channel LLR has a mean of 7.7 units and
a deviation of about 18 units. A g output on the correct path reaches 127 after adding
about 16 of them, while it is still only 1.7 deviations from zero, and the clip throws
away the evidence that the REP and SPC nodes near the end of the code sum up. The plain
build suffers far more (290 frames at AL16 and 113 at AL8), because its leaves take g
outputs built from up to 512 channel LLRs, where the fast build decides nodes of 32
bits or less from their own sums.

Candidate fixes
~~~~~~~~~~~~~~~

The cheapest fix changes no hardware. A gain control that holds the noise at fewer
soft-bit units raises the LLR that the engine can carry at every Es/N0. At 6 units the
limit stands for an LLR of 9.6 at -12.86 dB, and the soft-bit clip at 31 still sits 5
deviations out. In the handset the demodulator's own gain control sets this scale. We
compared the gain control with two changes to the design, a 9-bit engine LLR (limit 255)
and a repetition sum halved, with rounding, before it enters the engine.

.. list-table:: Block errors of 4,000 check frames
   :header-rows: 1

   * - Chain
     - K = 36, AL16
     - K = 36, AL8
     - K = 36, AL2
     - K = 36, AL1
     - K = 80, AL4, -3.27 dB
     - K = 164, AL8, -2.88 dB
   * - Floating-point decoder
     - 36
     - 39
     - 30
     - 46
     - 33
     - 40
   * - Design, noise at 10 units
     - 74
     - 46
     - 31
     - 47
     - 35
     - 41
   * - Noise at 8 units
     - 48
     - 41
     - 32
     - 46
     - 35
     - 41
   * - Noise at 6 units
     - 42
     - 42
     - 27
     - 47
     - 35
     - 40
   * - Noise at 5 units
     - 38
     - 45
     - 26
     - 46
     - 36
     - 44
   * - Noise at 4 units
     - 40
     - 42
     - 30
     - 49
     - 38
     - 41
   * - 9-bit engine LLR
     - 39
     - 45
     - 31
     - 47
     - 35
     - 41
   * - Repetition sum halved
     - 37
     - 44
     - 31
     - 47
     - 35
     - 41

We propose a gain control at 6 soft-bit units for the demodulator model. It takes AL16
from 74 to 42 block errors (36 for the floating-point decoder), and no other point gets
worse than with the design chain. Noise at 5 units does as well at AL16, but costs
frames at K = 164 with AL8. At the two points where the choice mattered we ran 4,000
more check frames (frames 4,000 to 7,999) with 5 and 6 units alone.

.. list-table:: Block errors of the 8,000 check frames 0 to 7,999
   :header-rows: 1

   * - Chain
     - K = 36, AL16
     - K = 164, AL8
   * - Floating-point decoder
     - 72 (0.90%)
     - 87 (1.09%)
   * - Design, noise at 10 units
     - 143 (1.79%)
     - 88 (1.10%)
   * - Noise at 6 units
     - 84 (1.05%)
     - 86 (1.08%)
   * - Noise at 5 units
     - 81 (1.01%)
     - 96 (1.20%)

The two design changes recover AL16 as well (39 and 37), and they leave the other points
where the design chain has them. The halved sum is nearly free in logic but changes the
bit-exact rate recovery, and the 9-bit LLR widens all 64 PEs and the LLR memories by an
eighth. The gain control gets the same result without touching the design.

Gain control at 6 units
~~~~~~~~~~~~~~~~~~~~~~~

We adopted the gain control at 6 soft-bit units for every model run (``FIGURES_NOISE`` in
``candidate.py``), and the stop tables of this release were fitted with it. Before the
change we ran the figures of ``make model`` at 6 units on the report frames, with fewer
noise-only decodes than the full run (4,000 frames a point and 4,000 noise-only decodes a
point, without any metric stop):

::

   python3 -m dv.model.figures --frames 4000 --noise 12000 --noise-units 6 --workers 2

The same frames at 10 units are those of the earlier report run. Every figure holds: the
three accuracy points and the PBCH point stay at or below 1.05%, K = 36 with AL16 drops
from 2.10% to 1.15%, and no noise-only decode gave a match.

.. list-table:: Block errors of 4,000 report frames, model without the metric stop
   :header-rows: 1

   * - Point
     - Noise at 10 units
     - Noise at 6 units
     - Noise-only cycles at 10 and 6 units
   * - K = 36, AL2, -3.60 dB
     - 40
     - 39
     - 77.0%, 76.9%
   * - K = 80, AL4, -3.27 dB
     - 34
     - 39
     - 90.4%, 90.5%
   * - K = 164, AL8, -2.88 dB
     - 38
     - 39
     - 86.5%, 86.8%
   * - PBCH, K = 56, AL8, -7.92 dB
     - 42
     - 42
     - 87.6%, 87.7%
   * - K = 36, AL1, -0.32 dB
     - 56
     - 57
     - 76.1%, 76.0%
   * - K = 36, AL4, -6.85 dB
     - 45
     - 47
     - 82.5%, 82.4%
   * - K = 36, AL8, -9.81 dB
     - 39
     - 35
     - 82.5%, 82.5%
   * - K = 36, AL16, -12.86 dB
     - 84
     - 46
     - 82.5%, 82.6%

At 6 units no noise-only decode gave a match, in 28,000 DCI decodes and 4,000 PBCH
decodes with eight RNTIs each. K = 80 with AL4 loses 5 more frames than at 10 units,
which is within the spread of the counts (the check frames gave 35 at both levels), and
K = 36 with AL1 stays above 1.25% at both levels, for the reason given above. The RTL
figures at 6 units are given under Measured figures.

The stage and candidate tables above were measured at 10 units. The design chain of
``fixed_point_study`` now follows the model at 6 units, and its chain "noise at 10"
gives the former design.

Measured figures
----------------

``make figures`` measures the accuracy, false-alarm and early-termination targets
on the RTL of the default build. Every register keeps its reset value except the
enable bit, the rings and the interrupt enables, and the testbench first reads
MARGIN_THRESH, the MSTOP_TABLE_L registers and CTRL back against the model's reset
values. The run is not part of CI.

Operating points
~~~~~~~~~~~~~~~~

The frames are drawn at the Es/N0 where the floating-point CA-SCL decoder with
L = 8 (``dv/model/float_scl.py``) gives about 1% block errors. The points were found
by search on that decoder with ``python3 -m dv.model.gen_operating_points``, which no
make target runs, and the final run of each had 20,000 frames. They are kept in
``dv/tests/cases/operating_points.txt`` and, for PBCH, in
``operating_points_pbch.txt`` (``--pbch``). The search runs and their 95% intervals
are listed in the model's README (Reference model, Operating points).

.. list-table::
   :header-rows: 1

   * - Point
     - Es/N0
     - Floating-point decoder, final run
   * - K = 36, AL2
     - -3.60 dB
     - 0.91%
   * - K = 80, AL4
     - -3.27 dB
     - 1.01%
   * - K = 164, AL8
     - -2.88 dB
     - 0.90%
   * - PBCH, K = 56, AL8 (E = 864)
     - -7.92 dB
     - 1.14%

The PBCH run sits above 1% inside its interval, so that point errs towards the
noisy side. We did not refine it further. The frames are built with py3gpp as the
model's candidate builder does, and they are written to the build folder only.
The soft bits pass through the gain control of the demodulator model, which holds
the noise at 6 soft-bit units (10 before release 1.2, Gain control at 6 units).

Method
~~~~~~

Accuracy and false alarms are counted at the top level (``dv/top/figures``), from
the descriptors that the block writes, so the block's own rate recovery from the
6-bit soft bits, RNTI match and margin decision are in the loop. Each slot holds
64 candidates (32 at AL8) on separate CCE sets of four carriers, with eight random
RNTIs per carrier. A frame is right only when exactly one descriptor is written for
its entry, with its kind, the transmitted RNTI and the payload, and nothing else is
reported for it. Every descriptor written for a noise-only candidate is a false
alarm.

Noise-only decodes write no descriptor, so the early-termination figure comes from
the engine testbench (``dv/unit/engine_figures``). It decodes the same noise-only
candidates once with early termination as after reset and once with it off, and
sums the cycles field of each result. Its own count from ``load_done`` to the done
beat agrees to within 0.5%. With early termination off a decode takes the same
number of cycles for every candidate of a point.

Every decode is also compared with the reference model, the descriptors, status
records and counters at the top level and the matches, early flags and final lists
in the engine testbench, so ``make figures`` is a long random regression as well. A
mismatch fails the run and prints the frame, the expected values and what was seen.
``make test`` runs a sample of 100 frames a point, the PBCH point included, and 500
noise-only decodes shared by the four points through the same testbenches
(``top/figures`` and ``unit/engine_figures``), and judges only the match with the
model.

The seeds are 10000 + 1000p + c for chunk c of the frames of point p and
20000 + 1000p + c for the noise-only candidates, with chunks of 512. The three DCI
points run 20,000 frames each and share 20,000 noise-only decodes, and the PBCH
point runs 4,000 frames and 20,000 noise-only decodes of its own.

Results on the RTL
~~~~~~~~~~~~~~~~~~

The last full run was made on the release 1.2 RTL (commit 269ee7a), with the stop tables
by code class and every register at its reset value, and with the gain control at 6
soft-bit units. It took 5,567 s with six jobs on a shared eight-core machine, and all
210 runs in it matched the model.

.. list-table::
   :header-rows: 1
   :widths: 18 10 26 22 24

   * - Point
     - Es/N0
     - Block errors (target 1.25%)
     - False alarms (target 2 in 20,000)
     - Noise-only cycles, early termination on over off (target 40%)
   * - K = 36, AL2
     - -3.60 dB
     - 1.15% (229 of 20,000)
     - 0
     - 72.7%
   * - K = 80, AL4
     - -3.27 dB
     - 1.08% (217 of 20,000)
     - 0
     - 70.4%
   * - K = 164, AL8
     - -2.88 dB
     - 1.12% (225 of 20,000)
     - 0
     - 53.8%
   * - All three
     -
     -
     - 0 in 20,000
     - 62.4%
   * - PBCH, K = 56, AL8
     - -7.92 dB
     - 0.95% (38 of 4,000)
     - 0 in 20,000
     - 81.0%

The block errors include 2, 1 and 1 wrong DCIs reported for a frame, and no wrong
PBCH. Every other error is a frame with no descriptor. Every noise-only decode ended
early. The cycle ratio of the mix is the sum of the cycles of the three points' noise-only
decodes with early termination over the same sum without it, so K = 164 weighs most. The
engine testbench's own count from ``load_done`` to the done beat gives 73.1%, 70.5%,
54.0%, 62.6% and 81.1%. The PBCH point uses a code that no table was fitted on.

One payload that no table fit used, K = 100 with AL4 (E = 432), was run on the same RTL
at its own floating-point 1% point (-2.08 dB, 0.80% over 2,000 frames, from
``operating_points_classes.txt``), with 4,000 frames and 4,000 noise-only decodes:

::

   python3 scripts/rtl_figures.py --points POINT.txt --no-pbch --frames 4000 --noise 4000

where POINT.txt holds that line of ``operating_points_classes.txt``. Its seeds are those of
point 0 of the full run, on another code. The run took 941 s with four jobs and matched
the model in all 16 runs. It gave 0.80% (32 of 4,000 frames, no wrong DCI), no false
alarm in 4,000 noise-only decodes, and 94.4% noise-only cycles, since every decode ended
early but late, after 540 of 572 cycles on average. K = 100 is near the top of class 2
(80 to 163), whose AL4 table was fitted at K = 80, so its steps leave far more room than
this code needs.

The early-termination target is missed on the RTL by about as much as on the model
(66.1% over the mix with ``make model``, on other seeds and frame counts). The decodes end
early only late in the code, because a table that is safe for the smallest payload of its
class must leave room for the correct path's growth there (Metric-stop tables, Fitting a class table).

The figures of release 1.1 (commit 445b8ec, one table per level, gain control at 10
units) were 1.11%, 1.07% and 1.07% at the three points, 0.88% at PBCH, 2 false alarms in
20,000, and 85.7% noise-only cycles over the mix.

Results on the RTL with the adaptive list
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``--adaptive`` the figures run sets CTRL.AL_ENABLE and leaves every other register at
its reset value, the gate entries included, so every first pass without a match
escalates. The top-level testbench counts block errors and false alarms as above. The
engine testbench decodes every candidate, frames and noise alike, once more with the list
on, and it still decodes the noise-only candidates with the list off, with early
termination as after reset and with it off. The noise-only cycle share with the list on
is the cycles of both passes over those of an L = 8 decode with early termination off,
as in the gate study (Escalation gate). An L = 2 pass includes the gate decision, and the
restart when the job escalates.

We ran only a short set on the RTL of commit 33e74ab, 200 frames at each point, 600
noise-only DCI decodes shared by the three DCI points and 200 PBCH decodes:

::

   make figures FIGURES_ARGS="--adaptive --frames 200 --noise 600 --pbch-noise 200"

On a heavily loaded shared machine it took 5,138 s with three jobs, of which the two
testbench builds took 3,339 s. All 8 chunks matched the model. The list-off block errors
are those of the full list-off run above (commit 269ee7a), which also gave no false alarm
in 20,000 DCI and 20,000 PBCH noise-only decodes. The list-off cycle shares are from this
run, on the same candidates as with the list on.

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 14 14 14

   * - Figure
     - K = 36, AL2 (N = 256)
     - K = 80, AL4 (N = 512)
     - K = 164, AL8 (N = 512)
     - PBCH, K = 56, AL8 (N = 512)
     - Target
   * - Block errors, list on
     - 2.00% (4 of 200)
     - 0.50% (1 of 200)
     - 1.00% (2 of 200)
     - 1.00% (2 of 200)
     - at most 1.25%
   * - Block errors, list off (commit 269ee7a)
     - 1.15% (229 of 20,000)
     - 1.08% (217 of 20,000)
     - 1.12% (225 of 20,000)
     - 0.95% (38 of 4,000)
     - at most 1.25%
   * - False alarms, list on
     - 0 of 200
     - 0 of 200
     - 0 of 200
     - 0 of 200
     - at most 2 in 20,000
   * - Noise-only cycles, list on, over L = 8 without early termination
     - 117.3%
     - 109.4%
     - 78.9%
     - 124.9%
     - 40% over the DCI points
   * - The same, list off
     - 73.4%
     - 71.5%
     - 53.0%
     - 81.0%
     - 40% over the DCI points
   * - Frames that escalated
     - 12 of 200
     - 14 of 200
     - 12 of 200
     - 13 of 200
     -
   * - Mean cycles of a frame, list on
     - 169.0
     - 328.3
     - 451.4
     - 253.9
     -
   * - L = 2 pass of a frame, mean and maximum
     - 155.4, 160
     - 291.4, 295
     - 403.9, 410
     - 228.6, 231
     - 450 at N = 512
   * - L = 8 pass of a frame, mean and maximum
     - 226.7, 245
     - 527.4, 536
     - 791.0, 791
     - 388.9, 415
     - 800 at N = 512
   * - L = 2 pass of a noise-only decode, mean and maximum
     - 106.2, 148
     - 202.0, 285
     - 203.7, 391
     - 180.8, 233
     - 450 at N = 512
   * - L = 8 pass of a noise-only decode, mean and maximum
     - 180.1, 245
     - 383.4, 536
     - 419.4, 791
     - 336.2, 415
     - 800 at N = 512

Over the three DCI points the noise-only decodes take 95.3% of a full decode's cycles
with the list on, against 62.5% with it off, so the 40% target is missed by more with the
list than without it. Every noise-only decode escalated, every second pass ended early,
and that L = 8 pass costs about as much as the whole decode with the list off, so the
L = 2 pass is added on top. A frame takes 169, 328, 451 and 254 cycles on average. This
run did not decode the frames with the list off. For comparison, an L = 8 decode without
early termination takes 244, 535, 790 and 414 cycles on these codes. Every pass stays within its budget at N = 512, with 410 of 450 cycles for the
L = 2 pass at K = 164 and 791 of 800 for the L = 8 pass.

The block errors and false alarms of this run are far too few to judge the targets. The 4
errors in 200 frames at K = 36 are 2.00%, but 200 frames cannot tell a loss of the list
from chance. No wrong DCI or PBCH was reported. The full set (4,000
frames a point, 20,000 noise-only DCI decodes and 20,000 PBCH decodes) has not been run
with the list on. On this machine at the load of this run, the short set cost about 2.2
job-seconds a frame and 3.8 a noise-only candidate, which puts the full set at about 17
hours with three jobs, or 12 hours with 4,000 PBCH decodes. The list-off run above needed
0.3 job-seconds a candidate. At that load the full set should take two to three hours
with three jobs:

::

   make figures FIGURES_ARGS="--adaptive --frames 4000"

``--stop-after SECONDS`` starts no further chunk after that time, and chunk c of every
point and kind runs before chunk c + 1 of any, so a stopped run covers the figures evenly
once it has run a chunk of each. It then ends with "figures INCOMPLETE". ``--from-logs``
prints the report again from the logs of an earlier run in the same build folder, with the
same options.

We then started the full set on the same commit, with no chunk started after 600 s:

::

   make figures FIGURES_ARGS="--adaptive --frames 4000 --stop-after 600"

It ran 4 of its 114 chunks in 1,353 s, all matching the model, so only K = 36 and K = 80
have figures, from 512 frames and 512 noise-only decodes each. The first 200 candidates
of each chunk are those of the short run, because a chunk draws from its own seed. The
block errors were 1.95% (10 of 512) at K = 36 and 0.59% (3 of 512) at K = 80, with no
false alarm in the 1,024 noise-only decodes. The noise-only cycles came to 116.4% and
109.1% with the list on, against 72.4% and 71.5% with it off. Frames escalated 37 and 39
times, and took 171.3 and 331.8 cycles on average. The L = 2 pass of a frame took at most
160 and 297 cycles and the L = 8 pass at most 245 and 536. The K = 36 errors stay high,
but 512 frames are still too few to call a miss of 1.25%, and the full list-off run lost
1.15% of 20,000 frames there.

Adaptive list
-------------

With the adaptive list enabled, a job is first decoded with a list of 2. Most jobs that
carry a codeword at a useful Es/N0 are found by that short pass, and only the others
are decoded again with the full list of 8. Each pass follows every rule above with L
taken as the pass's list size. The list is disabled at reset (CTRL.AL_ENABLE = 0),
because at the four operating points where we studied the escalation gate, no gate that
kept the block errors within 1.25% took fewer noise-only cycles than a single pass with
L = 8. Software can enable it. The model is ``dv/model/adaptive.py`` together with the
list-size input of ``dv/model/decoder.py`` (``decode(job, list_size=2)``).

A pass with a list of L
~~~~~~~~~~~~~~~~~~~~~~~

Only slots 0 to L - 1 take part. The pass starts with one active path in slot 0, and a
fork keeps the best L of the candidates of the active slots, ranked by metric and then
by candidate number 2s + b, with candidates of inactive slots last, exactly as for L =
8. The bit-1 candidates of slots with both candidates surviving go to the free slots
among 0 to L - 1 in ascending order. A Rate-1 node forks on T = min(L - 1, size)
positions and an SPC node on q_1 to q_(T-1) with T = min(L, size), after its parity
step. A REP node forks once and a Rate-0 node only adds its penalty, as before. So at
L = 2 every Rate-1, SPC and REP node forks exactly once.

For example, with all LLRs zero the four candidates of a full list of 2 are equal at
every fork. Candidates 0 and 1 (both children of slot 0) then survive, so slot 0 keeps
its bit-0 child and slot 1 is refilled from slot 0 with the bit-1 child, at every fork.

Each pass starts from the job's channel LLRs with a clean list, normalization sum and
CRC state (syndromes, hypothesis masks and marks). The distributed-CRC marks and the
metric stop act in each pass, and both passes use the table that the job copied at the
start of its decode. The final check and the margin are taken over the pass's own
active paths, so in a full list of 2 the margin is the other path's metric minus the
winner's.

Passes of a job
~~~~~~~~~~~~~~~

At the start of its decode a job latches the early-termination enable, the
adaptive-list enable and MARGIN_THRESH. With the adaptive list disabled, the job is one
pass with L = 8, exactly as in release 1.1. With it enabled:

1. The first pass runs with L = 2.
2. When it reports a match with a margin at or above MARGIN_THRESH, the job is done, and
   its matches at or above the threshold are its result.
3. Otherwise the gate decides from the first pass whether to escalate. If it does, a
   second pass with L = 8 decodes the same channel LLRs, and its result stands, with
   MARGIN_THRESH applied as usual. If it does not, the job ends with the first pass's
   outcome, not detected or terminated early.

The gate is a function of the first pass in the model (``adaptive.decode_job(job,
settings, gate)``), so any rule can be tried without touching the decode. The model
provides:

.. list-table::
   :header-rows: 1

   * - Gate
     - Escalates when
   * - ``gate_always``
     - every first pass without a match
   * - ``gate_no_metric_stop``
     - the metric stop did not end the first pass
   * - ``gate_metric(entry)``
     - the entry is 4095, or 16 x U <= entry x mean, with U the best path's
       unnormalized metric (the normalization sum plus the lowest active metric) and
       mean the job's mean channel magnitude as in the metric stop
   * - ``gate_both(entry)``
     - both of the two above

The metric gate is the one the engine builds. It reads the first pass where it ended,
so after a distributed-CRC stop it compares the metric reached at that point, and it
works with early termination off as well, when only the final check ends a pass. The
exact rule is given under Choice below.

Cycle budget at N = 512
~~~~~~~~~~~~~~~~~~~~~~~

The architecture allows an L = 2 pass at most 450 cycles at N = 512, including the gate
decision and the restart, and an L = 8 pass at most 800. The slot must also hold 64
decodes with every job escalating and early termination off. That is a lead-in of about
808 cycles before engine 1's first decode, 32 jobs of both passes on each engine, and
about 50 cycles for the last write, within 41,600 cycles.

We counted both passes on the frozen sets of every DCI K from 36 to 164 at the three
levels of N = 512 (E = 432, 864 and 1728, 387 codes), with the code construction of
this specification, by

::

   python3 -m dv.model.adaptive_study budget

The run walks each code tree from its info mask alone and checks the counts against the
decoder's own node account at L = 2 and L = 8, which agreed in every code. No N = 512
code has a frozen or an information leaf in the fast build, so every fork is a REP,
Rate-1 or SPC fork. E = 864 and 1728 repeat the same frozen set, so their counts are
equal. Each row below is the worst of the three levels for its K. The L = 2 pass is
counted with each of the two live paths on the PEs of four slots for every f and g pass
after the first fork, as the engine will share them, and it includes 8 cycles for the
gate decision and the restart (see the assumptions below). The job column is both passes
of an escalated job, whose slot bound follows from 808 + 32 x job + 50.

.. list-table::
   :header-rows: 1

   * - K
     - Worst E
     - L = 2 forks (REP, Rate-1, SPC)
     - L = 8 forks
     - L = 2 pass
     - L = 8 pass
     - Escalated job
     - Slot bound
   * - 36
     - 432
     - 6, 2, 4
     - 28
     - 199
     - 328
     - 527
     - 17,731
   * - 52
     - 432
     - 8, 2, 6
     - 44
     - 237
     - 398
     - 635
     - 21,188
   * - 68
     - 432
     - 10, 3, 8
     - 59
     - 278
     - 466
     - 744
     - 24,672
   * - 84
     - 432
     - 14, 7, 6
     - 73
     - 336
     - 557
     - 893
     - 29,423
   * - 100
     - 432
     - 10, 7, 8
     - 74
     - 339
     - 568
     - 907
     - 29,876
   * - 116
     - 432
     - 11, 7, 9
     - 82
     - 365
     - 638
     - 1,001
     - 32,903
   * - 132
     - 864
     - 14, 4, 12
     - 91
     - 386
     - 683
     - 1,070
     - 35,088
   * - 140
     - 864
     - 13, 8, 11
     - 98
     - 426
     - 738
     - 1,163
     - 38,078
   * - 156
     - 864
     - 15, 5, 13
     - 105
     - 411
     - 739
     - 1,150
     - 37,668
   * - 162
     - 432
     - 12, 9, 12
     - 110
     - 430
     - 768
     - 1,197
     - 39,159
   * - 163
     - 864
     - 13, 9, 12
     - 111
     - 442
     - 784
     - 1,226
     - 40,073
   * - 164
     - 864
     - 12, 10, 12
     - 112
     - 449
     - 793
     - 1,241
     - 40,574

Every L = 2 pass meets its 450-cycle budget. The worst is 449 cycles (448.5) at K = 164
with E = 864, and K = 163 follows with 442. The L = 8 pass stays within 800 cycles for
every K (793 at K = 164). The slot bound holds with every job escalating, 40,574 cycles
at K = 164 against 41,600.

How the two live paths share the PEs matters as much as the forks. Fewer forks save about
210 cycles at K = 164 (22 node forks instead of 100), but the fixed cost of each Rate-1,
SPC, REP and Rate-0 node stays, and so does every f and g pass of fewer than 32 LLRs a
path. The run therefore also gives the L = 2 pass under two other sharing rules:

.. list-table::
   :header-rows: 1

   * - PE sharing after the first fork
     - Worst L = 2 pass
     - Codes over 450 cycles
   * - Four slots' PEs a path on every f and g pass (the decoder's account)
     - 449 (K = 164)
     - none
   * - Four slots' PEs a path only on f and g passes of at least 32 LLRs a path
     - 466 (K = 164)
     - 6 (K = 163 and 164)
   * - None, 8 PEs a path
     - 592 (K = 164)
     - 183 (K = 86 and up)

Sharing only on the long passes is the rule of the lone path before the first fork, which
borrows the other slots' PEs only for a pass of at least 64 LLRs. Scaled to four slots it
leaves K = 163 and 164 over the budget at every level, so the engine shares on every pass.
The 1.5 cycles left at K = 164 are far inside the error of the estimate (2.4% of 450 is 11
cycles), so the budget is met only if the L = 2 engine is no slower per node than the L =
8 fit.

Assumptions of the estimate
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cycles come from the node account and the weights of ``dv/model/cycles.py``, which
were fitted to the fast-build engine bench with L = 8 (within 2.4% on the 78 full
decodes of the DCI grid). No engine with a list of 2 existed when the estimate was made,
so every L = 2 figure above rests on model assumptions. The RTL engine built since then
takes at most 408 cycles for the L = 2 pass at N = 512 and 791 for the L = 8 pass
(``unit/engine_fast:al_cycles``). The assumptions were:

* Each Rate-1 and SPC node (6.87 cycles), REP node (6.27), Rate-0 node (1.31) and node
  fork (2.67), and the start of a pass (9.9), costs the same at L = 2 as the L = 8 fit
  gives. A shorter sort of 4 candidates or a shorter node set-up would lower them.
* An f or g pass takes one cycle per word of the PEs a path holds. The lone path before the
  first fork keeps all 64 PEs for passes of at least 64 LLRs, as at L = 8, and each live path
  of a list of 2 holds 32 PEs on every pass.
* The gate decision and the restart of the second pass take 8 cycles in all (2 for the
  scaled compare, 6 to clear the list and CRC state and restart the walk). This is an
  allowance, not a count, and it is added to every escalated first pass.
* The CRC unit's event queue never stalls the engine. This does not hold in the worst
  case. At L = 2 a Rate-1 or SPC node sends its bits after one fork instead of seven, and
  the search of ``dv/model/crc_queue.py`` run with the forks of a list of 2 (``python3 -m
  dv.model.adaptive_study queue``) fills all 8 entries at K = 35 and 37 and 7 entries at
  21 other values of K. At L = 8 the same search stays at 5 (``--list-size 8``, as
  ``python3 -m dv.model.crc_queue`` gives). The search takes any node sequence, not the
  frozen sets of real codes, so the stall cycles of real decodes are not known. A full
  queue only makes the engine wait, and the decisions do not change.
* The lead-in of 808 cycles and the last write of 50 are the architecture's estimates.

Escalation gate
~~~~~~~~~~~~~~~

The gate sees a first pass that gave no match and decides whether the job gets its
second pass. We compared the gates of the model on the configuration of release 1.2: the
stop tables by code class and the class boundaries (56, 80, 164) at their reset values,
the demodulator model's gain control at 6 soft-bit units, MARGIN_THRESH at 0, the fast
build, and the L = 2 pass counted with the PE sharing of the budget above. The points are
the three accuracy points and the PBCH point, which use tables 4, 10, 15 and 13. The
frames are tuning frames of their own (signal seeds 310 to 313, noise seeds 410 to 413)
that no report, check or table fit uses. Each point has 4,000 frames and 3,000
noise-only decodes with eight random RNTIs each. Every frame is decoded with L = 2 and L
= 8 with early termination on, and a pass that a stop ended is decoded again with it
off, so every gate can be evaluated afterwards from the recorded passes for both
settings. The runs were

::

   python3 -m dv.model.adaptive_study gate --frames 4000 --noise 3000 --workers 3 \
       --save build/gate_rows.pkl
   python3 -m dv.model.adaptive_study gate --rows build/gate_rows.pkl --summary
   python3 -m dv.model.adaptive_study gate --rows build/gate_rows.pkl

The first took 1,104 s on 3 workers of a shared machine. The second prints the tables
below, and the third the entry fits with their even and odd frames (``--curve`` adds the
metric gate at given entries). Cycles are the node account of each pass, with 2 cycles
for the gate and 6 for a restart. The noise-only cycles count both passes of every
noise-only decode as a share of a full L = 8 decode with early termination off (248, 534,
793 and 416 cycles at the four points).

What each pass finds
^^^^^^^^^^^^^^^^^^^^

The list of 2 alone finds about 92.5% of the frames at these points, and the list of 8
finds 6.3% to 6.7% of them on top. No frame was found by the first pass and lost by the
second. Two frames at K = 36 gave a second match beside the transmitted DCI, one in both
passes and one in the list of 8 only. The block errors below count frames without the
transmitted DCI and leave these two out. No noise-only decode of these runs gave a match
in either pass. The false alarms were counted on decodes of their own (see False alarms
below).

.. list-table:: Early termination on, 4,000 frames a point
   :header-rows: 1

   * - Point
     - Found with L = 2
     - Found with L = 8
     - Found only after escalating
     - Noise-only cycles of the L = 2 pass alone
   * - K = 36, AL2, -3.60 dB
     - 3,702
     - 3,961
     - 259
     - 44.1%
   * - K = 80, AL4, -3.27 dB
     - 3,710
     - 3,962
     - 252
     - 38.4%
   * - K = 164, AL8, -2.88 dB
     - 3,700
     - 3,958
     - 258
     - 27.8%
   * - PBCH, K = 56, AL8, -7.92 dB
     - 3,688
     - 3,957
     - 269
     - 44.9%

A gate that escalated no noise-only decode would meet the 40% target at the DCI points
(36.8% on average), since the L = 2 pass with the present PE sharing is cheap. Everything
therefore rests on telling the weak frames from noise after the first pass.

Gates compared
^^^^^^^^^^^^^^

The metric and combined gates take, at each point, the smallest entry that loses no even
frame beyond escalating always, fitted apart for early termination on and off. Where no
entry of the combined gate gets there, it is shown at its largest entry, 4,080. The odd
frames are held out of every fit. A block error is a frame without its transmitted DCI
(or PBCH), and 50 of 4,000 is 1.25%. Each block-error cell gives the errors of all 4,000
frames, with those of the 2,000 odd frames in parentheses, and then the noise-only
cycles. The mean cycles of a frame are over all 4,000 frames, and the average of the
noise-only cycles is over the three DCI points. The reset gate chosen below escalates
exactly as "always" does.

.. list-table:: Early termination on: block errors (odd frames), noise-only cycles
   :header-rows: 1

   * - Gate
     - K = 36, AL2
     - K = 80, AL4
     - K = 164, AL8
     - PBCH, K = 56, AL8
     - DCI average
   * - adaptive list off
     - 39, 73.7%
     - 38, 70.8%
     - 42, 54.3%
     - 43, 81.1%
     - 66.3%
   * - always (and the reset gate)
     - 39 (18), 120.2%
     - 38 (17), 110.3%
     - 42 (21), 82.9%
     - 43 (19), 127.5%
     - 104.5%
   * - no metric stop
     - 39 (18), 111.5%
     - 69 (33), 93.3%
     - 84 (43), 38.2%
     - 53 (23), 114.4%
     - 81.0%
   * - metric
     - 40 (19), 112.8%
     - 38 (17), 110.2%
     - 43 (22), 82.8%
     - 43 (19), 126.3%
     - 101.9%
   * - both
     - 40 (19), 108.6%
     - 69 (33), 93.3%
     - 84 (43), 38.2%
     - 53 (23), 114.4%
     - 80.0%

.. list-table:: Early termination on: noise-only decodes escalated, mean cycles of a frame
   :header-rows: 1

   * - Gate
     - K = 36, AL2
     - K = 80, AL4
     - K = 164, AL8
     - PBCH, K = 56, AL8
   * - adaptive list off
     - -, 248
     - -, 534
     - -, 792
     - -, 415
   * - always (and the reset gate)
     - 3,000, 182
     - 3,000, 350
     - 3,000, 498
     - 3,000, 276
   * - no metric stop
     - 2,561, 182
     - 1,800, 345
     - 413, 487
     - 2,343, 274
   * - metric
     - 2,722, 182
     - 2,995, 350
     - 2,995, 497
     - 2,958, 276
   * - both
     - 2,460, 182
     - 1,800, 345
     - 413, 487
     - 2,343, 274

With early termination off no stop acts, so "no metric stop" is "always" and "both" is
"metric":

.. list-table:: Early termination off: block errors (odd frames), noise-only cycles
   :header-rows: 1

   * - Gate
     - K = 36, AL2
     - K = 80, AL4
     - K = 164, AL8
     - PBCH, K = 56, AL8
     - DCI average
   * - adaptive list off
     - 37, 100.0%
     - 36, 100.0%
     - 39, 100.0%
     - 43, 100.0%
     - 100.0%
   * - always (and the reset gate)
     - 37 (16), 169.8%
     - 36 (16), 160.1%
     - 39 (19), 156.6%
     - 43 (19), 160.7%
     - 162.1%
   * - no metric stop
     - 37 (16), 169.8%
     - 36 (16), 160.1%
     - 39 (19), 156.6%
     - 43 (19), 160.7%
     - 162.1%
   * - metric
     - 38 (17), 150.8%
     - 36 (16), 147.9%
     - 42 (22), 123.2%
     - 44 (20), 149.9%
     - 140.6%
   * - both
     - 38 (17), 150.8%
     - 36 (16), 147.9%
     - 42 (22), 123.2%
     - 44 (20), 149.9%
     - 140.6%

.. list-table:: Early termination off: noise-only decodes escalated, mean cycles of a frame
   :header-rows: 1

   * - Gate
     - K = 36, AL2
     - K = 80, AL4
     - K = 164, AL8
     - PBCH, K = 56, AL8
   * - adaptive list off
     - -, 248
     - -, 534
     - -, 793
     - -, 416
   * - always (and the reset gate)
     - 3,000, 186
     - 3,000, 354
     - 3,000, 502
     - 3,000, 279
   * - no metric stop
     - 3,000, 186
     - 3,000, 354
     - 3,000, 502
     - 3,000, 279
   * - metric
     - 2,444, 186
     - 2,638, 354
     - 2,005, 502
     - 2,681, 279
   * - both
     - 2,444, 186
     - 2,638, 354
     - 2,005, 502
     - 2,681, 279

The script also fits each entry to the accuracy limit itself, the smallest entry that
keeps the even frames within 1.25% (25 of 2,000). The entries of the metric gate are:

.. list-table:: Metric gate: entries fitted on the even frames
   :header-rows: 1

   * - Point
     - Early termination
     - No loss beyond always: entry
     - Block errors (odd frames), noise-only cycles
     - Within 1.25%: entry
     - Block errors (odd frames), noise-only cycles
   * - K = 36, AL2
     - on
     - 1,168
     - 40 (19), 112.8%
     - 1,120
     - 46 (21), 108.7%
   * -
     - off
     - 1,280
     - 38 (17), 150.8%
     - 1,232
     - 43 (18), 140.0%
   * - K = 80, AL4
     - on
     - 2,144
     - 38 (17), 110.2%
     - 2,112
     - 45 (21), 109.6%
   * -
     - off
     - 2,432
     - 36 (16), 147.9%
     - 2,208
     - 52 (28), 122.0%
   * - K = 164, AL8
     - on
     - 1,136
     - 43 (22), 82.8%
     - 1,104
     - 52 (27), 80.0%
   * -
     - off
     - 1,264
     - 42 (22), 123.2%
     - 1,232
     - 48 (24), 109.8%
   * - PBCH, K = 56, AL8
     - on
     - 2,592
     - 43 (19), 126.3%
     - 2,576
     - 44 (19), 125.4%
   * -
     - off
     - 2,752
     - 44 (20), 149.9%
     - 2,704
     - 45 (20), 144.8%

The combined gate takes the same entries with early termination off. With it on, it
reaches either fit only at K = 36 (1,168 and 1,120), where the 1.25% fit gives 46 (21)
block errors and 104.5% noise-only cycles. At the other three points even its largest
entry loses more than 1.25% of the even frames.

The best gate of each point that stays within 1.25% on the even frames is the combined
gate at K = 36 with early termination on and the metric gate everywhere else. Averaged
over the DCI points, these take 98.0% noise-only cycles with early termination on,
against 66.3% with the list off, and 123.9% with it off, against 100%. So a 1.25%
criterion does not change the choice below. Note also that the 1.25% fits do not hold on
the held-out frames at every point. K = 164 with early termination on has 27 odd-frame
errors and K = 80 with it off has 28, both above 25 of 2,000.

Why the gates fail
^^^^^^^^^^^^^^^^^^

The stop condition loses frames. The metric stop ends the first pass of 38, 55 and 14
frames at K = 80, K = 164 and PBCH (2 at K = 36), and 31, 42 and 10 of them are frames
that the list of 8 finds. The stop tables were fitted on decodes with a list of 8, not
on first passes with a list of 2, where the list holds fewer paths near the transmitted
one. So "no metric stop" and "both" lose those frames, and K = 164 ends at 84 block errors (2.1%), even though its noise-only
cycles fall to 38.2%.

The metric condition cannot separate the weak frames from noise. The table gives its
statistic as an entry, 16 x U / mean with U the unnormalized best metric, at the end of
the first pass.

.. list-table::
   :header-rows: 1

   * - Point
     - Early termination
     - Frames found only after escalating: median, 90th percentile, largest
     - Noise-only decodes: 1st percentile, 10th percentile, median
   * - K = 36, AL2
     - on
     - 892, 1,056, 1,172
     - 624, 748, 952
   * -
     - off
     - 996, 1,144, 1,296
     - 904, 976, 1,112
   * - K = 80, AL4
     - on
     - 1,796, 2,056, 2,144
     - 1,013, 1,344, 1,796
   * -
     - off
     - 1,852, 2,160, 2,424
     - 1,724, 1,824, 1,988
   * - K = 164, AL8
     - on
     - 944, 1,081, 1,138
     - 589, 691, 987
   * -
     - off
     - 973, 1,158, 1,300
     - 1,072, 1,133, 1,224
   * - PBCH, K = 56, AL8
     - on
     - 2,194, 2,454, 2,579
     - 1,562, 2,019, 2,331
   * -
     - off
     - 2,290, 2,531, 2,771
     - 2,205, 2,312, 2,459

With early termination on, the distributed-CRC and metric stops end every noise-only
first pass early, where the metric is still low, so much of the noise sits below the weak
frames and the gate lets it through. With it off, the two overlap over most of their range. Note
also that the mean channel magnitude is only 3 to 6 with the gain control at 6 units, so
the scaled limit moves in steps of 20% to 33% of itself between neighbouring means. The
fitted entries also differ between the two settings of early termination by 6% to 13%,
and one table entry has to serve both.

One decibel higher
^^^^^^^^^^^^^^^^^^

At 1 dB above each point nearly every frame is found by the first pass, which is where
the adaptive list could pay off. We ran 1,000 frames and 500 noise-only decodes a
point, with

::

   python3 -m dv.model.adaptive_study gate --frames 1000 --noise 500 --offset 1.0 \
       --workers 3 --save build/gate_rows_1db.pkl --summary
   python3 -m dv.model.adaptive_study gate --rows build/gate_rows_1db.pkl

The first took 619 s and the second prints the fits. These runs draw from the same seeds
as the runs at the points, so their noise is that of the frames above at a lower level
and not an independent sample, and 500 even frames are a small base for a fit. Every
figure of this part carries that caveat.

The list of 8 alone had 1, 0, 0 and 0 block errors with early termination on and none
with it off, and escalating always gave the same. Frames took 168, 318, 444 and 250
cycles on average against 248, 534, 793 and 416 with the adaptive list off (early
termination on). The noise-only decodes cost about as much as at the operating points,
107.5% on average over the DCI points against 68.3%. Taking both together, the adaptive
list with every entry at 4095 saves cycles only when more than 60%, 50%, 41% and 54% of
the candidates at the four points carry a codeword.

The entries fitted at the operating points for early termination on, applied to these
frames, lost no frame beyond the list of 8 with it on and one at K = 36 with it off, and
they still left the noise-only cycles at 113.9%, 112.5%, 87.8% and 126.1%. Fitted again
on these frames, with no loss beyond always on the even frames, the entries of the
metric gate come out lower:

.. list-table:: Metric gate fitted at 1 dB above each point
   :header-rows: 1

   * - Point
     - Entry, early termination on
     - Block errors (odd frames), noise-only cycles
     - Entry, early termination off
     - Block errors (odd frames), noise-only cycles
   * - K = 36, AL2
     - 864
     - 2 (2), 60.5%
     - 1,280
     - 0 (0), 150.7%
   * - K = 80, AL4
     - 2,032
     - 0 (0), 108.1%
     - 2,032
     - 0 (0), 117.8%
   * - K = 164, AL8
     - 736
     - 0 (0), 31.6%
     - 736
     - 0 (0), 55.8%
   * - PBCH, K = 56, AL8
     - 2,480
     - 0 (0), 118.9%
     - 2,528
     - 0 (0), 128.0%

With early termination on, these entries take 66.7% noise-only cycles on average over
the DCI points, against 68.3% with the list off, at the cost of one frame at K = 36
(2 of 1,000 against 1, and it is an odd frame). With it off they take 108.1% against
100%. So at this Es/N0 the metric gate does save a little with early termination on.
The fit within 1.25% goes further and gives entry 0 at every point, which keeps nearly
every job in the list of 2. It loses 5, 6, 2 and 11 frames of 1,000 (3, 3, 0 and 6 of the
500 odd frames) and takes 37.8% noise-only cycles with early termination on and 60.7%
with it off. The entries that suit 1 dB above the points (864, 2,032, 736 and 2,480
with early termination on) differ from those fitted at the points (1,168, 2,144, 1,136
and 2,592), so the right entry depends on Es/N0, and one table entry serves every Es/N0
of its code class.

False alarms
^^^^^^^^^^^^

At the reset entries every first pass without a match escalates, so a noise-only decode
with the list enabled runs a pass with L = 2 and then one with L = 8, and either pass can
report a false match. We counted these on noise-only decodes of their own, shared by the
points as in the noise runs of the figures: 20,000 DCI decodes with eight random RNTIs
each, split 6,667, 6,667 and 6,666 over the three accuracy points, and 6,666 PBCH
decodes at the PBCH point. They come from noise seeds 900 to 903, which no other run
uses. The configuration is that of the study above, with the reset gate. Every decode is
run with early termination on and off, and the list off is counted on the same decodes
as their pass with L = 8 alone. The run

::

   python3 -m dv.model.adaptive_study alarms --noise 20000 --workers 3 \
       --save build/alarm_rows.pkl

took 3,028 s on 3 workers of a shared machine (``--rows`` counts a saved run again). The
bound is the one-sided 95% Clopper-Pearson bound on the share of decodes with a false
alarm.

.. list-table:: False alarms of noise-only decodes, reset gate
   :header-rows: 1

   * - Kind
     - Early termination
     - Adaptive list
     - Decodes
     - Escalated
     - False alarms
     - 95% upper bound
   * - DCI, eight RNTIs
     - on
     - on
     - 20,000
     - 20,000
     - 0
     - 1.5 per 10,000
   * -
     - on
     - off
     - 20,000
     - -
     - 0
     - 1.5 per 10,000
   * -
     - off
     - on
     - 20,000
     - 20,000
     - 0
     - 1.5 per 10,000
   * -
     - off
     - off
     - 20,000
     - -
     - 0
     - 1.5 per 10,000
   * - PBCH
     - on
     - on
     - 6,666
     - 6,666
     - 0
     - 4.5 per 10,000
   * -
     - on
     - off
     - 6,666
     - -
     - 0
     - 4.5 per 10,000
   * -
     - off
     - on
     - 6,666
     - 6,666
     - 0
     - 4.5 per 10,000
   * -
     - off
     - off
     - 6,666
     - -
     - 0
     - 4.5 per 10,000

No pass gave a match, neither the list of 2 nor the list of 8, so the list on and off
cannot be told apart on these decodes. With no event the rate can only be bounded. The
bound of 1.5 per 10,000 for the DCI decodes does not show the target of 1 per 10,000,
which would need about 30,000 decodes without a match.

Choice
^^^^^^

We chose the metric condition alone as the rule, the adaptive list disabled at reset,
and every gate entry at 4095:

.. list-table::
   :header-rows: 1

   * - Field
     - Reset
     - Meaning
   * - CTRL.AL_ENABLE
     - 0
     - Every job is one pass with L = 8.
   * - GATE_THRESH[t], t = 0 to 19
     - 4095
     - Bypass. A first pass without a match always escalates.
   * - Gate rule
     - metric
     - As below.

The engine escalates a first pass that has no match at or above MARGIN_THRESH when the
entry of the job's table is 4095, or when 16 x U <= entry x mean, compared as integers.
U is the normalization sum plus the lowest active path metric where the first pass
ended, taken without wrapping (17 bits), and mean is the job's mean channel magnitude.
Entry 4095 is an explicit bypass and sets no limit, so it escalates every such first
pass, even when the mean is 0. For entries up to 4094 the compare is exactly the model's
U <= (entry x mean) >> 4, and with a mean of 0 only a first pass with U = 0 escalates.
For example, entry 1,168 with a mean of 5 gives 16 x U <= 5,840, so the job escalates
up to U = 365 and is held back from U = 366 on. The gate has no stop condition.

The reasons, in the order of the criteria, are these.

* Accuracy. "Always" keeps the accuracy of the list of 8, and so does the metric rule
  at 4095, which escalates exactly as "always" does. Both gave the block errors of the
  list of 8 at every point (39, 38, 42 and 43 of 4,000 with early termination on, 37,
  36, 39 and 43 with it off), which leaves 7 to 14 frames of room to the 1.25% limit.
  The stop condition, alone or in the combination, loses 10 to 42 frames at three of the
  points with the present tables (84 block errors at K = 164), and it cannot act with
  early termination off.
* False alarms. No noise-only decode gave a false alarm at the reset gate, with the list
  on or off and with early termination on or off (0 in 20,000 DCI decodes with eight
  RNTIs, below 1.5 per 10,000 with 95% confidence, and 0 in 6,666 PBCH decodes).
* Noise-only cycles. At the four points no gate lowered them below the adaptive list
  off, neither the fits that lose no frame beyond always nor those within 1.25%. The
  best gates of the first kind take 101.9% on average over the DCI points with early
  termination on, against 66.3% with the list off, and 140.6% with it off, against 100%.
  Those of the second kind take 98.0% and 123.9%. So the adaptive list stays off at
  reset.
* Enabling. Software can enable the list where most candidates carry a codeword. At 1 dB
  above the points a frame takes 56% to 68% of its cycles with every entry at 4095, and
  the list saves cycles once more than 41% to 60% of the candidates carry a codeword.
  Note that this rests on 1,000 frames and 500 noise-only decodes a point, drawn from the
  seeds of the runs at the points.
* Entries. The metric entries fitted at tables 4, 10, 15 and 13 save at most 7.4 points
  of noise-only cycles with early termination on, and 11 to 33 points with it off, where
  123% to 151% remain. With early termination on they cost one frame at two of the
  points (K = 36 and K = 164), and with it off one to three frames at three points (K =
  36, K = 164 and PBCH), on the held-out odd frames as on all frames. The fitted entries
  also move with Es/N0 (864, 2,032, 736 and 2,480 at 1 dB above the points), and the
  other 16 tables were not studied. So we left every entry at 4095, where the gate never
  holds a job back. Software that enables the list can fit its own entries for the Es/N0
  it expects, from the curves (``--curve``).

The model holds the reset values as ``AL_ENABLE_RESET`` and ``GATE_ENTRIES_RESET`` in
``dv/model/adaptive.py``, the rule as ``gate_rule(entry)`` and the gate of a job at reset
as ``gate_reset(t)``, with t = 4 x level + class of the job's table. The model tests
check the bypass with a mean of 0 and the compare at 16 x U = entry x mean.

The adaptive list has not been through ``make model``, and the false alarms above were
counted on the model only. On the RTL it has been through a short ``make figures`` run
with 200 frames a point (Results on the RTL with the adaptive list), which gave 95.3%
noise-only cycles over the DCI points against 62.5% with the list off. The 40% target is
missed at these points with the adaptive list off as well (66.3% on these frames).

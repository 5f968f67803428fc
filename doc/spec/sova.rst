NP-SOVA engine
==============

``wrc_sova_engine`` is a radix-4 soft-output Viterbi detector for the 16-state
trellis of four bits of memory. It takes one sample pair a cycle, computes
pattern-dependent noise-predictive branch metrics with the extrinsic prior
included, runs a one-cycle add-compare-select on 12-bit modulo path metrics
and keeps decisions and reliabilities in a 48-bit register exchange. Every
input pair leaves as a decision pair and an extrinsic LLR pair exactly 37
cycles after it entered. The engine never stalls. The detector bank holds four
engines and one ``wrc_sova_tables``, which derives the coefficient table set of
each sector from the zone's noise-predictor fields and the sector's GPR target.

Bits and samples are numbered in time order. ``a[k]`` is bit ``k`` (0 or 1),
``A[k] = 2 a[k] - 1`` its NRZ level, and ``y[k]`` the signed 8-bit equalized
sample of bit ``k``, where -128 marks an erased sample. An LLR or prior is
positive when it favours bit 0.

Engine ports
------------

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock and synchronous active-low reset
   * - ``in_valid``
     - in
     - 1
     - a sample pair is present; high on every cycle while a window is open
   * - ``in_first``
     - in
     - 1
     - first pair of a window
   * - ``in_last``
     - in
     - 1
     - last pair of a window
   * - ``in_known``
     - in
     - 1
     - with ``in_first``, start from state ``in_state``; otherwise all states
       start equal
   * - ``in_state``
     - in
     - ``STATE_W`` (4)
     - start state, the most recent bit in bit 0
   * - ``in_history``
     - in
     - 2 x ``SAMPLE_W`` (16)
     - with ``in_first``, the two samples before the window, ``y[k-2]`` in
       bits 7:0 and ``y[k-1]`` in bits 15:8
   * - ``in_sample``
     - in
     - 2 x ``SAMPLE_W`` (16)
     - ``y[k]`` in bits 7:0 and ``y[k+1]`` in bits 15:8
   * - ``in_prior``
     - in
     - 2 x ``PRIOR_W`` (12)
     - extrinsic prior of bit ``k`` in bits 5:0 and of bit ``k+1`` in bits
       11:6, two's complement
   * - ``in_emit``
     - in
     - 2
     - bit 0 for bit ``k``, bit 1 for bit ``k+1``: the bit's LLR is wanted
   * - ``in_tag``
     - in
     - ``TAG_W``
     - window identifier, carried through unchanged
   * - ``in_table``
     - in
     - ``TABLE_W`` (1,152)
     - table set of the window, sampled with ``in_first``
   * - ``out_valid``
     - out
     - 1
     - ``in_valid`` delayed by 37 cycles
   * - ``out_first``, ``out_last``, ``out_emit``, ``out_tag``
     - out
     - 1, 1, 2, ``TAG_W``
     - ``in_first``, ``in_last``, ``in_emit`` and ``in_tag`` delayed by 37
       cycles
   * - ``out_llr``
     - out
     - 2 x ``LLR_W`` (12)
     - extrinsic LLR of bit ``k`` in bits 5:0 and of bit ``k+1`` in bits 11:6
   * - ``out_dec``
     - out
     - 2
     - decision of bit ``k`` in bit 0 and of bit ``k+1`` in bit 1 (1 for bit 1)

``out_llr`` and ``out_dec`` are defined only for bits whose ``out_emit`` is
set, and for those only when the rules of the section on windows are kept.
Elsewhere their values are not specified and a model must not compare them.

.. list-table:: Engine parameters and widths
   :header-rows: 1

   * - name
     - value
     - meaning
   * - ``TAG_W``
     - 8 (parameter)
     - width of ``in_tag`` and ``out_tag``
   * - ``TABLE_W``
     - 1,152 (parameter, must keep its value)
     - width of a table set
   * - ``SAMPLE_W``
     - 8
     - equalized sample
   * - ``PRIOR_W``, ``LLR_W``
     - 6
     - prior and output LLR
   * - ``STATE_W``
     - 4
     - trellis state, 16 states
   * - ``METRIC_W``
     - 12
     - path metric, modulo 4,096
   * - ``BRANCH_W``
     - 8
     - metric of one bit, at most 255
   * - ``REL_W``
     - 7
     - reliability, at most 127
   * - ``SPAN``
     - 48
     - register-exchange span in bits

Table set
---------

A table set holds, for each conditioning pattern ``c`` (0 to 7), four fields
of 48 bits in all, and for each five-bit branch pattern ``q`` (0 to 31) a
derived ideal level ``D``.

.. list-table:: Table set layout
   :header-rows: 1

   * - field
     - bits
     - format
   * - ``S(c)``, scaled inverse deviation
     - ``48c + 12 : 48c``
     - 13-bit unsigned, 12 fraction bits
   * - ``B1(c)``, ``S(c) * p1(c)``
     - ``48c + 27 : 48c + 13``
     - 15-bit two's complement, 12 fraction bits
   * - ``B2(c)``, ``S(c) * p2(c)``
     - ``48c + 42 : 48c + 28``
     - 15-bit two's complement, 12 fraction bits
   * - ``L(c)``, log-variance term
     - ``48c + 47 : 48c + 43``
     - 5-bit unsigned, metric units
   * - ``D(q)``, derived ideal level
     - ``384 + 24q + 23 : 384 + 24q``
     - 24-bit two's complement, 12 fraction bits

Table derivation
----------------

``wrc_sova_tables`` samples its inputs in a cycle where ``start`` is high and
``busy`` is low. Counting that cycle as cycle 0, ``busy`` is high in cycles 1
to 36 and ``done`` is high in cycle 37 only. ``table_set`` holds the finished
set from cycle 37 until the next accepted ``start``, and its value while
``busy`` is high is not specified. A ``start`` while ``busy`` is high is
ignored, and the inputs may change once ``start`` has been taken. The unit
handles one branch pattern a cycle through a five-stage pipeline.

.. list-table:: wrc_sova_tables ports
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock and synchronous active-low reset
   * - ``start``
     - in
     - 1
     - derive a table set from the inputs of this cycle
   * - ``busy``
     - out
     - 1
     - high from the cycle after an accepted ``start`` to the cycle before
       ``done``
   * - ``done``
     - out
     - 1
     - one-cycle pulse, ``table_set`` is complete
   * - ``np_p1``
     - in
     - 8 x ``NP_COEF_W`` (80)
     - ``p1(c)`` of pattern ``c`` in bits ``10c + 9 : 10c``
   * - ``np_p2``
     - in
     - 8 x ``NP_COEF_W`` (80)
     - ``p2(c)``, same layout
   * - ``np_var``
     - in
     - 8 x ``VAR_W`` (56)
     - variance code ``v(c)`` in bits ``7c + 6 : 7c``
   * - ``target_g1``, ``target_g2``
     - in
     - ``TARGET_W`` (8) each
     - GPR target of the sector from ``fr_desc``, two's complement, six
       fraction bits
   * - ``table_set``
     - out
     - ``TABLE_W`` (1,152)
     - table set in the layout above

``NP_COEF_W`` is 10, ``VAR_W`` is 7 and ``TARGET_W`` is 8, as local
parameters of the unit. ``TABLE_W`` is a parameter and must keep its value.

The inverse deviation and the log-variance come from a constant table indexed
by the variance code. The table is generated, and both entries are exact
roundings of

``S(v) = round(4096 * sqrt(2) * 2^(-v/16))`` and ``L(v) = round(v * ln(2) / 4)``

for ``v`` from 0 to 127 (``S(0)`` = 5,793, ``S(127)`` = 24, ``L(127)`` = 22).
No entry lies near a rounding tie, so a double-precision model reproduces it.

With ``S(c) = S(v(c))``, integer codes ``p1``, ``p2``, ``g1`` and ``g2`` and
``>>`` an arithmetic right shift (rounding towards minus infinity), the unit
computes

``B1(c) = (S(c) * p1(c) + 128) >> 8``

``B2(c) = (S(c) * p2(c) + 128) >> 8``

``L(c) = L(v(c))``

The ideal level of three bits ``t`` (bit 0 the most recent) is kept in half
sample units,

``I(t) = 64 A0 + g1 A1 + g2 A2``, where ``Ai = 2 t[i] - 1``,

so the ideal sample ``32 (A[k] + g1/64 A[k-1] + g2/64 A[k-2])`` equals
``I / 2``. A branch pattern ``q`` holds ``a[k]`` in bit 0 to ``a[k-4]`` in
bit 4, its conditioning pattern is ``c = q mod 8`` (bits ``a[k]``,
``a[k-1]``, ``a[k-2]``), and

``E(q) = 256 I(q[2:0]) - p1(c) I(q[3:1]) - p2(c) I(q[4:2])``

``D(q) = (S(c) * E(q) + 256) >> 9``

None of these values saturates: ``|B|`` is at most 11,586, ``|E|`` at most
409,600 and ``|D|`` at most 4,634,400.

Configuration fields
--------------------

The noise-predictor fields live in the zone banks. Their reset values give a
plain Viterbi detector (no prediction, equal variances) matched to white noise
of variance 128 at the equalizer output.

.. list-table::
   :header-rows: 1

   * - name
     - width
     - signedness
     - scope
     - reset value
   * - ``np_p1`` (8 fields, pattern 0 to 7)
     - 10 each
     - signed, 8 fraction bits (``p1 = code / 256``)
     - per zone
     - 0
   * - ``np_p2`` (8 fields)
     - 10 each
     - signed, 8 fraction bits
     - per zone
     - 0
   * - ``np_var`` (8 fields)
     - 7 each
     - unsigned, ``variance = 2^(code/8)`` in squared sample LSB
     - per zone
     - 56

A variance below 1 is programmed as 0 and one above ``2^(127/8)`` as 127. The
noise statistics keep ``p1``, ``p2`` and the variance of the whitened error for
each pattern ``c``, which is taken from the decided bits ``a[k]``, ``a[k-1]``
and ``a[k-2]`` exactly as above.

Branch metric
-------------

The metric of bit ``k`` on branch pattern ``q`` is the negative log-likelihood
in units of a quarter nat,

``4 (w^2 / (2 var(c)) + ln(var(c)) / 2)`` with
``w = e[k] - p1(c) e[k-1] - p2(c) e[k-2]`` and ``e[j] = y[j] - ideal level``,

plus the prior term, computed from the table set as follows. ``y0``, ``y1``
and ``y2`` are the samples ``y[k]``, ``y[k-1]`` and ``y[k-2]``.

1. ``P(c) = S(c) y0 - B1(c) y1 - B2(c) y2`` for each of the eight patterns
   (24-bit two's complement, exact).
2. ``X(q) = P(c) - D(q)`` for each of the 32 branch patterns (25-bit, exact).
3. ``m(q) = min(255, (|X(q)| + 128) >> 8)``, the whitened error in units of
   1/16, rounded half away from zero and limited.
4. ``s(q) = (m(q)^2 + 128) >> 8``, at most 254.
5. The channel term is ``s(q) + L(c)``, or 0 when any of ``y[k]``, ``y[k-1]``
   and ``y[k-2]`` is -128.
6. With the prior ``r`` of bit ``k`` (a 6-bit code in units of half a nat),
   the prior term is ``2 r`` for a branch with ``a[k] = 1`` when ``r > 0``,
   ``-2 r`` for a branch with ``a[k] = 0`` when ``r < 0``, and 0 otherwise.
7. The branch metric ``b(q)`` is the sum of the channel and prior terms,
   limited to 255.

The prior term differs from half the prior with the bit's sign by an amount
that is the same for both values of ``a[k]``, so it changes no comparison. A
prior code of -32 is used as it stands. Step 5 keeps an erased run from
leaving confident wrong LLRs on the two bits after it, whose predictors would
otherwise use the erased samples.

The first pair of a window takes ``y[k-2]`` and ``y[k-1]`` from
``in_history``. Later pairs use the samples of the pair before.

Add-compare-select
------------------

The state after bit ``k`` is ``a[k]`` in bit 0 to ``a[k-3]`` in bit 3. One
cycle takes the pair of bits ``k`` and ``k+1`` from the path metrics ``M`` of
the states after bit ``k-1`` to those after bit ``k+1``. The new state
``s'`` has four candidates ``j`` = 0 to 3 (the values of ``a[k-4]`` and
``a[k-3]``). For candidate ``j`` the predecessor is ``p = 4j + s'[3:2]``, the
branch pattern of bit ``k`` is ``q0 = 8j + s'[3:1]``, that of bit ``k+1`` is
``q1 = 16 j[0] + s'``, and

``C(j) = (M(p) + b_k(q0) + b_k+1(q1)) mod 4096``.

Candidate ``x`` is less than candidate ``z`` when bit 11 of
``(C(x) - C(z)) mod 4096`` is set. The winner ``w`` is the candidate that no
other candidate is less than, and among equal candidates the one with the
lowest ``j``. The new metric is ``M'(s') = C(w)``. There is no other
normalization.

The comparison is exact while two candidates differ by less than 2,048. Every
state can be reached from any other in four bits, and a bit adds between 0
and 255, so the states' metrics never spread by more than 1,020 and two
candidates differ by at most 1,530.

Soft output
-----------

Each state ``s`` keeps an exchange register of ``SPAN`` entries. Entry ``n``
holds the decision ``d_s[n]`` and reliability ``r_s[n]`` of the bit ``n``
positions before the newest bit of the state's survivor. For a loser ``i`` of
``s'`` the metric difference is

``delta(i) = min(127, (C(i) - C(w)) mod 4096)``.

With ``p(j)`` the predecessor of candidate ``j``, the update of ``s'`` is

* ``d[0] = s'[0]``, ``d[1] = s'[1]``, ``r[0] = r[1] = 127``;
* for ``n`` from 2 to 47, ``d[n] = d_p(w)[n-2]`` and ``r[n]`` is the minimum
  of ``r_p(w)[n-2]`` and of ``delta(i)`` over every loser ``i`` with
  ``d_p(i)[n-2]`` different from ``d[n]``.

After each update the state ``b`` with the least new metric (lowest index on
ties, by the modulo comparison above) gives the output pair. Entry 47 of ``b``
is bit ``k`` and entry 46 is bit ``k+1`` of the pair that entered 23 updates
earlier. The decision and the reliability of a bit therefore see 47 (bit
``k``) or 46 (bit ``k+1``) later bits, which fits the 64-bit tail of a window.
Note that the survivors need not have merged 47 bits back, in particular when
many branch metrics are limited to 255, so the entries must be read from the
best state of the same update and not of the one before.

The a posteriori value of a bit, in quarter nats, is ``r`` for decision 0 and
``-r`` for decision 1. With ``r_in`` the prior code of the same bit, the
extrinsic value is

``x = app - 2 r_in`` (quarter nats)

``llr = sign(x) min(31, (|x| + 1) >> 1)``

so the output LLR is in units of half a nat, rounded half away from zero, and
symmetric. A reliability of 127 stands for any larger value. Because the
prior never exceeds 16 nats, a limited reliability still gives an extrinsic
value of at least 31 in the right direction.

Windows
-------

A window starts with ``in_first`` and ends with ``in_last``, and the bank
presents a pair on every cycle in between. The next window may start in the
cycle after ``in_last``. A window is at least 24 pairs long. The first pair of
a window replaces the path metrics by zero. With ``in_known`` the
predecessors other than ``in_state`` are invalid. An invalid candidate never
wins over a valid one, its ``delta`` is 127, and a state is valid when any of
its candidates is, so every state is valid again after two pairs. The best
state is chosen among the valid states only.

The output of a pair is formed 23 updates after the pair entered, so an
emitted bit must have at least 23 pairs after it in its own window. A later
window start would otherwise reset the metrics under it. The 64-bit tail
(32 pairs) keeps this rule. Bits near the start of a window need no special
care, because every entry that takes part in their updates was written in the
same window. The warm-up only lets the metrics settle. Cycles with
``in_valid`` low are still clocked through the trellis as a pair of erased
samples with a zero prior, so every branch metric is 0, and their output
carries ``out_valid`` low.

``in_table`` is sampled with ``in_first`` and used for every pair of the
window, including the pairs still in the pipeline after the next window has
started.

Reset
-----

``rst_n`` clears ``out_valid`` and the flags on their way to the output, sets
every path metric to zero and every state valid, and clears the control of
``wrc_sova_tables`` (``busy`` and ``done`` low). The exchange registers, the
table copies and the data pipeline are not reset. Pairs in flight are lost,
including a pair whose output would appear in a cycle with ``rst_n`` low. The
first pair after a reset must carry ``in_first``, and it may come in the first
cycle after the release. A ``start`` in that cycle is accepted as well.

Timing
------

.. list-table::
   :header-rows: 1

   * - step
     - cycles
   * - input register
     - 1
   * - branch metrics (multiply, predict, subtract, round, square, limit)
     - 6
   * - radix-4 sum
     - 1
   * - add-compare-select
     - 1
   * - metric differences and their minima over the losers
     - 2
   * - register exchange
     - 1
   * - best-state pick and LLR
     - 2
   * - exchange span (23 pairs)
     - 23
   * - total, ``in_*`` to ``out_*``
     - 37

The add-compare-select loop holds the 12-bit candidate adds, six compares and
the select. Each compare takes the two metrics and the two branch sums into a
single carry chain, and a window start clears the metric registers at their
input, so the start flag stays out of the loop. The register exchange loop
holds an 8-way choice of a precomputed minimum (one for each pattern of
disagreeing predecessors), a 7-bit compare and the select. The best state is
found by a tree of modulo compares over two cycles, in parallel with the
metric differences, and it reaches the pick in the cycle in which the
exchange registers hold the same update.

Checkers
--------

The checkers are bound in ``rtl/checkers/wrc_sova_engine_checker.sv``.

.. list-table::
   :header-rows: 1

   * - module
     - assertion
   * - ``wrc_sova_acs``
     - A reference compare-select in wide arithmetic makes the same choice
       as the engine on every state that has a valid candidate, and the
       engine's metrics equal its own modulo 4,096.
   * - ``wrc_sova_acs``
     - Two valid candidates entering one compare differ by at most 1,530,
       and so by less than 2,048.
   * - ``wrc_sova_acs``
     - The metrics of the valid states spread by at most 1,020.
   * - ``wrc_sova_engine``
     - ``out_valid`` is ``in_valid`` 37 cycles earlier, and ``out_first``,
       ``out_last``, ``out_emit`` and ``out_tag`` are their inputs 37
       cycles earlier.
   * - ``wrc_sova_engine``
     - The inputs keep the window rules: no gap inside a window, every
       window opened by ``in_first``, at least 24 pairs a window and at least
       23 pairs after the last emitted one.
   * - ``wrc_sova_engine``
     - No emitted LLR is -32.
   * - ``wrc_sova_tables``
     - ``done`` follows an accepted ``start`` after exactly 37 cycles with
       ``busy`` high in between, and lasts one cycle.

Verification
------------

The smoke tests compare the RTL with a reference written from this chapter
in Python (``dv/sova/sova_ref.py``), with every checker on, from a random
initial state.

.. list-table::
   :header-rows: 1

   * - make target
     - what it checks
   * - ``test-sova_rom``
     - The committed constant table equals the output of its generator.
   * - ``test-sova_tables``
     - Nine table sets (reset values, random fields and the range corners)
       equal the reference bit for bit, ``done`` comes after 37 cycles, a
       ``start`` while busy is ignored, and a reset in mid-derivation is
       followed by a correct derivation started in the first cycle after it.
   * - ``test-sova_engine``
     - Every emitted decision and LLR of 1,315 cycles equals the reference,
       in order and with its tag. The windows cover a known start, warm-up
       starts, back-to-back windows, an idle gap, an erased run, priors from
       the true bits and at full range, three table sets with extreme
       coefficients, a maximum-magnitude prior against full-scale samples,
       an erased flush, and a reset in mid-window followed by a window in
       the first cycle after it. The reference decisions of the first
       window, at a low noise level, must match the written bits.
   * - ``test-det_sova_engine``
     - Every emitted decision and LLR of 300 random windows on each of three
       seeds equals the C model (``dv/model/sova_model.c``), with
       ``|p1|`` up to 160, ``|p2|`` up to 120 and ``v`` from 30 to 72, 60
       table derivations and a reset in mid-window. The model's own spread,
       candidate difference and compare checks must stay inside the bounds
       above.
   * - ``test-det_sova_corners``
     - The same with every coefficient field at a limit of its register or
       drawn over its whole range (``p1`` and ``p2`` from -512 to 511,
       ``v`` from 0 to 127, ``g1`` and ``g2`` from -128 to 127), including
       sets with every field at its lowest or highest value, 24 table
       derivations from the same corners, and the maximum priors against
       maximum-error samples, on three seeds.
   * - ``test-top_sova_far_predictors``
     - The first four sectors of the noise convergence run from far-off
       predictors at the top level: every LLR and decision beat equals the
       detector model.

Timing and area have not been signed off in the project flow.

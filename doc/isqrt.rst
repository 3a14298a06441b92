==========================================
isqrt: pipelined integer square root
==========================================

.. contents::
   :local:
   :depth: 1

Overview
========

isqrt computes, for every radicand ``x`` it accepts, the integer square root
and the remainder of the scaled radicand ``X = x * 4**FRAC_BITS``::

   root = floor(sqrt(X))            remainder = X - root**2,  0 <= remainder <= 2*root

With ``FRAC_BITS`` = 0 this is the plain integer square root; with
``FRAC_BITS`` = F the root is ``sqrt(x)`` with F fraction bits, truncated.
The spectrometer uses it for energy reconstruction from pulse heights.

The block is a companion of nibble-scrub for the same instrument and is
usable alone: its own top module ``isqrt``, its own package, no TMR and no
memory. The root is found by the non-restoring algorithm, ``BITS_PER_CYCLE``
root bits per pipeline stage, fully pipelined with a valid/ready handshake
on both sides: one result per cycle whenever the output is ready, results in
order, each with the tag it was given. A two-entry output buffer decouples
the sides, so that ``in_ready`` and ``out_valid`` both come from flops and no
combinational path runs from ``out_ready`` to ``in_ready``: a chain of such
blocks adds no ready path from one to the next.

One clock, ``clk``. One reset, ``rst_n``, active low, asserted
asynchronously; its deassertion must be synchronous to ``clk`` (the system's
reset controller provides that; the block holds no synchronizer).

Parameters
==========

==================  =======  =====================================================
name                default  rule
==================  =======  =====================================================
``RADICAND_W``      32       even, 2 to 64
``FRAC_BITS``       0        0 to 16
``BITS_PER_CYCLE``  2        1, 2 or 4, and a divisor of ``ROOT_W``
``TAG_W``           8        1 to 64; the tag rides along unchanged
==================  =======  =====================================================

Derived constants (functions of ``sq_pkg``; the widths also in ``sq_types``):

=================  ============================  ==========  ==================================
name               value                         default     meaning
=================  ============================  ==========  ==================================
``ROOT_W``         ``RADICAND_W/2 + FRAC_BITS``  16          root bits
``SCALED_W``       ``2 * ROOT_W``                32          bits of ``X``
``REM_W``          ``ROOT_W + 1``                17          remainder bits (it is at most
                                                             ``2*root``)
``PART_REM_W``     ``ROOT_W + 2``                18          partial remainder, two's
                                                             complement
``NUM_STAGES``     ``ROOT_W / BITS_PER_CYCLE``   8           iteration stages
``LATENCY``        ``NUM_STAGES + 1``            9           cycles, accept to result when
                                                             the output buffer is empty
=================  ============================  ==========  ==================================

An illegal parameter set stops elaboration with a message naming the rule.
The rules are functions of ``sq_pkg`` (one place), and every module that
takes the parameters checks them.

Ports
=====

``in_ready``, ``out_valid`` and the three result outputs come straight from
flops. ``out_ready`` and ``in_valid`` reach only flop inputs (the buffer's
control, its data enables and stage 1's valid bit); no port reaches an
output port through logic.

=================  =====  ==============  ==============================================
port               dir    width           meaning
=================  =====  ==============  ==============================================
``clk``            in     1               the one clock
``rst_n``          in     1               asynchronous assert, synchronous release
``in_valid``       in     1               a radicand is offered
``in_ready``       out    1               the block takes it in this cycle
``in_radicand``    in     ``RADICAND_W``  ``x``, unsigned
``in_tag``         in     ``TAG_W``       sideband, returned with the result
``out_valid``      out    1               a result is offered
``out_ready``      in     1               the consumer takes it in this cycle
``out_root``       out    ``ROOT_W``      ``floor(sqrt(x * 4**FRAC_BITS))``
``out_rem``        out    ``REM_W``       ``x * 4**FRAC_BITS - out_root**2``
``out_tag``        out    ``TAG_W``       the ``in_tag`` of the same radicand
=================  =====  ==============  ==============================================

Algorithm
=========

Notation: ``n = ROOT_W``; the scaled radicand ``X`` has ``2n`` bits, cut
into ``n`` pairs ``p_1 .. p_n`` from the most significant end
(``p_j = X[2(n-j)+1 : 2(n-j)]``). Because ``X = x * 4**FRAC_BITS``, the
first ``RADICAND_W/2`` pairs are the pairs of ``x`` and the last
``FRAC_BITS`` pairs are zero. ``Q_j`` is the root of the first ``j`` pairs
(``j`` bits), ``R_j`` the signed partial remainder.

Recurrence
----------

Start with ``R_0 = 0``, ``Q_0 = 0``. For iteration ``j = 1 .. n``:

=====================  =============================================  ==============
sign of ``R_(j-1)``    ``R_j``                                        operation
=====================  =============================================  ==============
``R_(j-1) >= 0``       ``4*R_(j-1) + p_j - (4*Q_(j-1) + 1)``          subtract
``R_(j-1) < 0``        ``4*R_(j-1) + p_j + (4*Q_(j-1) + 3)``          add
=====================  =============================================  ==============

and then the root bit ``q_j = 1`` if ``R_j >= 0``, else ``0``;
``Q_j = 2*Q_(j-1) + q_j``. In bits: the shifted remainder is ``{R, p_j}``,
the operand is ``{Q, 0, 1}`` to subtract or ``{Q, 1, 1}`` to add.

Sign rule
---------

The sign of the partial remainder alone chooses the operation: subtract
when it is zero or positive, add when it is negative. A negative remainder
is never restored; the next iteration's addition makes up for it. Each
iteration is therefore exactly one adder/subtractor and the root bit is the
inverted sign bit of its result.

Why it works: ``Q_j = floor(sqrt(X_j))`` for the leading ``2j`` bits
``X_j``, and ``R_j = X_j - Q_j**2`` when ``q_j = 1`` but
``R_j = X_j - (Q_j + 1)**2`` when ``q_j = 0``. So
``-(2*Q_j + 1) <= R_j <= 2*Q_j``, and ``R_j`` fits in ``j + 2`` bits two's
complement. Iteration ``j`` is computed at that width (``j + 2`` bits,
modulo ``2**(j+2)``), which is exact because the true result fits;
between stages the partial remainder is carried sign-extended to
``PART_REM_W`` bits.

Final remainder correction
--------------------------

After iteration ``n``, ``Q_n`` is the root. If ``R_n >= 0`` it is the
remainder. If ``R_n < 0`` it is ``X - (root + 1)**2`` and the remainder is
``R_n + 2*Q_n + 1``. The corrected value lies in ``0 .. 2*root`` and is
output as ``REM_W`` unsigned bits. The correction is done once, in
``sq_fix``, on the way into the output register.

Worked example
--------------

``RADICAND_W`` = 8, ``FRAC_BITS`` = 0, ``x`` = 99 = ``01 10 00 11``
(binary pairs), so ``n`` = 4; result root 9, remainder 18:

===  =====  ==============  ==================  =========  =====
j    p_j    R_(j-1)         operation           R_j        Q_j
===  =====  ==============  ==================  =========  =====
1    1      0               subtract 1          0          1
2    2      0               subtract 5          -3         2
3    0      -3              add 11              -1         4
4    3      -1              add 19              18         9
===  =====  ==============  ==================  =========  =====

``R_4`` = 18 >= 0 needs no correction. For ``x`` = 200 the same steps give
``Q_4`` = 14 and ``R_4`` = -25, corrected to -25 + 29 = 4
(``14**2 + 4 = 200``).

Pipeline
========

::

      in_radicand, in_tag                               advance = in_ready (to every stage register)
      in_valid && in_ready        R = 0, Q = 0        <-----------------------------+
          |                                                                        |
   +------v-------+     +--------------+            +--------------+      +--------+---------+
   | sq_stage 1   |     | sq_stage 2   |            | sq_stage S   |      | sq_fix           |
   | iterations   |---->| iterations   |--> ... --->| iterations   |----->| correction       |
   | 1 .. B       |     | B+1 .. 2B    |            | n-B+1 .. n   |      | R < 0 ? R + 2Q+1 |
   | [valid, R,   |     | [valid, R,   |            | [valid, R,   |      | output buffer:   |
   |  Q, x, tag]  |     |  Q, x, tag]  |            |  Q, tag]     |      | [first] [second] |
   +--------------+     +--------------+            +--------------+      | [ready]          |
                                                                          +--------+---------+
          B = BITS_PER_CYCLE, S = NUM_STAGES = ROOT_W / B                          |
                                                                     out_valid, out_root,
                                                                     out_rem, out_tag

Inside one stage, ``BITS_PER_CYCLE`` iterations follow each other
combinationally between the previous stage's register (or the input ports,
for stage 1) and the stage's own register::

   R, Q, x, tag  --> iteration j ----> iteration j+1 --> ... --> [register] --> next stage
   from previous     sign(R)? add :    sign(R_j)? add :           enable: advance
   register          sub, q_j = !sign  sub, q_(j+1)               valid: async reset

Stage ``k`` (1-based) performs iterations ``(k-1)*B + 1`` to ``k*B`` and
consumes the pairs of ``x`` that they need: its register holds the unused
bits of ``x`` shifted to the top, the partial root right-aligned and the
partial remainder sign-extended. The iterations of stage 1 start from
constants and are narrow (``j + 2`` bits), so the input ports' delay is not
added to a full-width adder chain. Pairs beyond ``x`` (the
``FRAC_BITS`` zero pairs) are zeros shifted in from below.

Output buffer
-------------

``sq_fix`` corrects the last stage's remainder and writes the result into a
two-entry buffer. The first entry drives the outputs; the second (the skid
entry) takes a result that leaves the last stage while the first is held by
``out_ready`` low. A flop, ``ready``, holds "the skid entry is empty"; it is
``in_ready`` and the pipeline's ``advance``::

                       corrected result (R + 2Q + 1 if R < 0)
                                 |
                   +-------------+--------------+
                   |                            |
                   v                            v
             +-----------+   older first   +-----------+
             |  second   |---------------->|  first    |----> out_valid, out_root,
             |  (skid)   |                 |  entry    |      out_rem, out_tag
             +-----+-----+                 +-----+-----+
                   |  empty                      ^ taken when out_valid && out_ready
                   v                             |
              [ready flop] ----> in_ready, advance of every stage

========================  ==================================================
event in a cycle          effect at the clock edge
========================  ==================================================
``ready`` high and the    the result enters the first entry if it is empty
last stage holds a        or taken in this cycle, else the skid entry
result (a push)
first entry taken or      it takes the skid entry's result if there is one
empty                     (the older), else the pushed one, else empties
skid entry full and the   the skid entry holds; ``ready`` stays low
first entry not taken
========================  ==================================================

``ready`` loads "the skid entry will be empty" every cycle, so it is high
exactly when the buffer holds fewer than two results. A bubble leaving the
last stage enters neither entry: the buffer holds results only.

Latency
=======

``LATENCY = ROOT_W / BITS_PER_CYCLE + 1`` cycles: ``NUM_STAGES`` stage
registers and the buffer's first entry. A radicand accepted in cycle ``t``
(``in_valid`` and ``in_ready`` high in cycle ``t``) gives its result on the
outputs in cycle ``t + LATENCY`` when ``in_ready`` stays high in between and
the result ahead of it has been taken by then. The skid entry adds no cycle:
a result enters it only when it would otherwise wait.

In general, with ``e`` the cycle in which the result leaves the last stage
(the ``NUM_STAGES``-th cycle after ``t`` with ``in_ready`` high), it is on
the outputs from cycle ``e + 1``, or from the cycle after the result ahead of
it is taken, whichever is later.

Latency in cycles for the tested parameter sets (every one is legal):

==============  =============  ==========  ========  ========  ========
``RADICAND_W``  ``FRAC_BITS``  ``ROOT_W``  B = 1     B = 2     B = 4
==============  =============  ==========  ========  ========  ========
16              0              8           9         5         3
16              4              12          13        7         4
32              0              16          17        **9**     5
32              4              20          21        11        6
64              0              32          33        17        9
64              4              36          37        19        10
==============  =============  ==========  ========  ========  ========

The defaults are in bold. An odd ``ROOT_W`` allows only ``BITS_PER_CYCLE``
= 1; a ``ROOT_W`` of 2 modulo 4 allows 1 and 2.

Throughput: one radicand per cycle in and one result per cycle out while
``out_ready`` stays high. ``in_ready`` falls only when the buffer holds two
results, which takes a cycle with ``out_ready`` low; once ``out_ready`` is
high again, ``in_ready`` is high from the next cycle on and the outputs
deliver a result in every cycle in between (the skid entry's).

Handshake
=========

A transfer happens at a rising edge of ``clk`` at which both valid and
ready of that side are sampled high, and at no other time.

Rules
-----

* **Advance.** ``advance = in_ready``, a flop: high when the buffer holds
  fewer than two results. In every cycle the stages either all load
  (``advance`` high) or all hold. ``in_ready`` never depends on ``in_valid``
  or, in the same cycle, on ``out_ready``.
* **in_ready** is low in reset and in cycle 0 high. An advancing cycle loads
  stage 1 with ``in_valid`` as its valid bit; a cycle with ``in_valid`` low
  sends a bubble.
* **out_valid** comes from the buffer's first entry and never depends on
  ``out_ready`` in the same cycle. Once raised, it stays high with
  ``out_root``, ``out_rem`` and ``out_tag`` unchanged until the cycle in
  which ``out_ready`` is high.
* **Upstream obligation.** A raised ``in_valid`` must stay high, with
  ``in_radicand`` and ``in_tag`` unchanged, until ``in_ready``. A source
  that withdraws an offer breaks the protocol: the block still takes only
  what is offered in a cycle with ``in_ready`` high, and the bound checker
  flags the violation.
* **Order and count.** Every accepted radicand produces exactly one result,
  in acceptance order, with its own tag. Nothing is created, lost or
  duplicated by back-pressure.
* **Back-pressure.** The buffer absorbs two results: the one on the outputs
  and one more, which the pipeline hands over in a cycle with ``out_valid``
  high and ``out_ready`` low. From the next cycle the pipeline holds, bubbles
  included, until the cycle after ``out_ready`` is sampled high with the
  buffer full. Bubbles that leave the last stage while ``advance`` is high
  vanish, so the buffer closes gaps between results.
* **Output data between results.** The first entry loads its data only with
  a valid result, so ``out_root``, ``out_rem`` and ``out_tag`` keep the last
  result while ``out_valid`` is low. Before the first result after reset
  they are undefined.

Back-pressure
-------------

An example with ``LATENCY`` = 3 (``RADICAND_W`` 16, ``BITS_PER_CYCLE`` 4,
``FRAC_BITS`` 0): stage 1, stage 2, the first entry. The source offers A to F
with a gap in cycle 2; the consumer holds ``out_ready`` low in cycles 4, 5, 6
and 9. A dot is a bubble or an empty entry; ``(F)`` is data held with
``out_valid`` low::

   cycle        0   1   2   3   4   5   6   7   8   9  10  11  12  13
   in_valid     1   1   0   1   1   1   1   1   1   0   0   0   0   0
   in data      A   B   .   C   D   E   F   F   F   .   .   .   .   .
   in_ready     1   1   1   1   1   1   0   0   1   1   0   1   1   1
   stage 1      .   A   B   .   C   D   E   E   E   F   .   .   .   .
   stage 2      .   .   A   B   .   C   D   D   D   E   F   F   .   .
   out_valid    0   0   0   1   1   1   1   1   1   1   1   1   1   0
   out data     .   .   .   A   B   B   B   B   C   D   D   E   F  (F)
   skid entry   .   .   .   .   .   .   C   C   .   .   E   .   .   .
   out_ready    1   1   1   1   0   0   0   1   1   0   1   1   1   1

A, accepted in cycle 0, is out in cycle 3 (0 + ``LATENCY``). B reaches the
outputs in cycle 4 and is held there until cycle 7. The pipeline still
advances in cycles 4 and 5: the bubble behind B leaves stage 2 in cycle 4
and vanishes, and C, which leaves stage 2 in cycle 5, goes into the skid
entry. With two results buffered, ``in_ready`` is low in cycles 6 and 7 and
the pipeline holds; F waits. B is taken in cycle 7, C moves to the first
entry, and ``in_ready`` is high again in cycle 8, where D leaves stage 2
straight into the first entry as C is taken: no cycle without a result at
the outputs. In cycle 9 ``out_ready`` is low once more while E leaves stage
2: E waits in the skid entry and ``in_ready`` is low for cycle 10 alone.

Cycle-accurate rule
-------------------

Number the stage slots 1 to ``NUM_STAGES``, each a valid bit with its data,
and hold the buffer as a queue of at most two results. In every cycle after
reset:

1. ``in_ready = advance`` = (the queue holds fewer than two results at the
   start of the cycle); ``out_valid`` = (the queue is not empty) and the
   outputs show its head.
2. At the clock edge: if ``out_valid`` and ``out_ready``, the head leaves
   the queue. Then, if ``advance``: the result in slot ``NUM_STAGES``, if
   valid, joins the queue at its tail; slot ``i+1`` takes slot ``i`` for
   every ``i``; and slot 1 takes ``in_valid`` with the result that
   ``in_radicand`` and ``in_tag`` will produce. The output data keep their
   old value while the queue is empty.

Reset
=====

``rst_n`` low clears at once the valid bit of every stage, both buffer
entries and the ready flop, so ``in_ready`` and ``out_valid`` are low during
reset and radicands in flight are discarded. No transfer happens in a cycle
with ``rst_n`` low. **Cycle 0** begins at the first rising edge of ``clk``
at which ``rst_n`` is sampled high; from cycle 0 the pipeline and the buffer
are empty and ``in_ready`` is high. Data registers (partial remainders,
roots, radicand bits, tags, both buffer entries' results) are not reset:
nothing reads them before a valid bit says they are loaded.

Upsets
------

The block holds no TMR: its only control state is its valid bits and the
ready flop, and one upset there costs at most one result, which the bound
checkers report in simulation. The block never locks up: the rules above
leave any combination of its control flops within a cycle of ``out_ready``
high, so from the next result on it works as specified, without a reset.

=======================  ===================================================
upset in                 effect
=======================  ===================================================
a stage's valid bit      one result created (from the stage's stale data)
                         or one lost
the first entry's valid  set: one result created, the stale first entry
(``out_valid``)          shown again; cleared: the shown result lost
the skid entry's valid   set: a stale result shown after the first entry's,
                         or in place of the one that leaves the last stage
                         in that cycle; cleared: the result it held lost
the ready flop           cleared: the stages and ``in_ready`` hold one
                         cycle, nothing lost; set with the buffer full: the
                         result that leaves the last stage in that cycle is
                         lost (or takes the skid entry's place)
a data register          one wrong result, in its place and order
=======================  ===================================================

Units and interfaces
====================

Each unit is one module in ``rtl/isqrt/``, listed in compile order by
``rtl/isqrt/isqrt.f``; the checkers are in ``rtl/isqrt/chk/`` with their
own file list ``chk.f``. Between units, signals are named
``source_destination_meaning_stage`` with units ``pipe``, ``stage``,
``fix``, ``prev`` (the stage before), ``next`` (the stage after), ``all``,
and stages ``a`` (the accept cycle), ``k`` (a stage register, indexed by
stage number), ``l`` (the last stage register) and ``o`` (the output
register).

==========  ====================================================================
unit        function
==========  ====================================================================
sq_pkg      parameter rules, derived widths, latency, operand suffixes, the
            structs (``sq_types``, a parameterized class used only as a
            namespace for typedefs)
sq_stage    ``BITS_PER_CYCLE`` iterations and the stage register with its valid
sq_pipe     ``in_ready`` (the ready flop's value), the stage chain from the
            input ports
sq_fix      final remainder correction, the two-entry output buffer, the
            ready flop (``advance``)
isqrt       top, wiring only
==========  ====================================================================

Structs (``sq_pkg::sq_types #(RADICAND_W, FRAC_BITS, TAG_W)``):

==================  ===========================================================
type                fields
==================  ===========================================================
``partial_t``       ``rem`` (``PART_REM_W``, two's complement), ``root``
                    (``ROOT_W``, right-aligned), ``radicand`` (``RADICAND_W``,
                    unused bits of ``x`` at the top), ``tag``
``raw_result_t``    ``rem`` (``PART_REM_W``, before correction), ``root``, ``tag``
``result_t``        ``rem`` (``REM_W``), ``root``, ``tag``
==================  ===========================================================

Signals at the top:

=========================  ================  ===================================
signal                     type              meaning
=========================  ================  ===================================
``pipe_fix_valid_l``       1                 the last stage holds a radicand
``pipe_fix_raw_l``         ``raw_result_t``  its root and uncorrected remainder
``fix_pipe_advance_o``     1                 the ready flop: the buffer holds
                                             fewer than two results
=========================  ================  ===================================

Unit port lists (every unit takes ``RADICAND_W``, ``FRAC_BITS``,
``BITS_PER_CYCLE``, ``TAG_W`` by name; ``sq_stage`` also its ``STAGE``
number, 1 to ``NUM_STAGES``)::

   sq_stage #(..., STAGE)
     in  clk, rst_n
     in  fix_all_advance_o
     in  prev_stage_valid_k
     in  partial_t prev_stage_partial_k
     out stage_next_valid_k                   register, async reset
     out partial_t stage_next_partial_k       register, no reset

   sq_pipe #(...)
     in  clk, rst_n
     in  in_valid, [RADICAND_W-1:0] in_radicand, [TAG_W-1:0] in_tag
     out in_ready
     in  fix_pipe_advance_o
     out pipe_fix_valid_l
     out raw_result_t pipe_fix_raw_l

   sq_fix #(...)
     in  clk, rst_n
     in  pipe_fix_valid_l, raw_result_t pipe_fix_raw_l
     in  out_ready
     out fix_pipe_advance_o
     out out_valid, out_root, out_rem, out_tag

Instance names: ``u_pipe`` and ``u_fix`` in ``isqrt``; stage ``k`` is
``u_pipe.gen_stage[k].u_stage`` (``k`` from 1), its registers ``valid_q``
and ``partial_q``. In ``sq_fix`` the first entry is ``valid_q`` and
``result_q``, the skid entry ``skid_valid_q`` and ``skid_q``, the ready flop
``ready_q``.

Assertions
==========

Bound checker modules in ``rtl/isqrt/chk/`` hold the concurrent assertions;
every simulation binds them with assertions on. Each starts checking at the
first reset, since flops start random.

================  ==================================================================
checker           properties
================  ==================================================================
sq_io_chk         upstream holds a raised ``in_valid`` with stable radicand and tag
(``isqrt``)       until ``in_ready``; ``out_valid`` holds with stable outputs until
                  ``out_ready``; ``in_ready`` low in reset and, from cycle 0, high
                  exactly when the checker's own copy of the buffer (the queue of
                  the cycle-accurate rule) holds fewer than two results; results
                  counted out never exceed radicands counted in, and the difference
                  equals the checker's own count of accepted radicands in flight (at
                  most ``LATENCY + 1``); each result is on the outputs in the cycle
                  the cycle-accurate rule gives; each result carries
                  the tag of its radicand and ``out_root**2 + out_rem`` equals
                  its radicand times ``4**FRAC_BITS``, with ``out_rem <= 2*out_root``
sq_pipe_chk       radicands into stage 1 minus those handed to ``sq_fix`` equals
(``sq_pipe``)     the number of set stage valid bits; each stage's valid bit is the
                  accepted input valid of as many advancing cycles before as its
                  number; nothing moves in a cycle without ``advance``
sq_stage_chk      a valid stage register holds ``-(2Q+1) <= R <= 2Q`` and the last
(``sq_stage``)    root bit is the inverted sign of ``R``; the register holds without
                  ``advance``
sq_fix_chk        a valid result has ``0 <= out_rem <= 2*out_root``; it is the raw
(``sq_fix``)      remainder, plus ``2Q+1`` if that was negative, with root and tag
                  unchanged; the buffer is a queue of at most two: the skid entry
                  full only with the first entry full, results out in the order
                  they left the last stage, none lost or created; ``advance`` is
                  high exactly when the skid entry is empty, and the outputs change
                  only when the first entry loads a result
================  ==================================================================

Verification
============

The test plan: a reference model and tests in ``tests/isqrt``, written
from this document by someone other than the designer, with expected
values from Python's ``math.isqrt``: every radicand at ``RADICAND_W`` 16; random and
corner values (0, 1, the maximum, every power of two, squares and squares
plus and minus one) at 32 and 64; builds at ``BITS_PER_CYCLE`` 1, 2 and 4
and ``FRAC_BITS`` 0 and 4; random back-pressure and input gaps, reset in
mid-stream, random initial state; throughput and the latency of every
result measured against the rules above.

Test plan and cover points
==========================

Every simulation build is instrumented (Verilator ``--coverage-line
--coverage-user``) and writes its coverage data; ``make coverage-isqrt``
runs the block's tests once, merges what that run wrote with
``verilator_coverage`` and fails below 90 % of the design's line points or
below 90 % of its branch points, or if any cover point below was never hit.
Points are counted as for nibble_scrub (its specification, "Test plan and
cover points"): line and branch points of the design only, once for each
parameter set a point is elaborated under; the checkers carry only their
cover properties, and one bound in several builds counts as hit when any of
them hits it. Excluded from line coverage, each region marked in the source
with its reason: the constant functions of ``sq_pkg`` and its type-namespace
class, neither of which runs in simulation.

One ``make coverage-isqrt`` run merged 28 simulations: 100.0 % of the line
points (1170 of 1170), 99.5 % of the branch points (848 of 852) and all 39
cover points below. The missed points, not excluded: the add arm of stage 1's
only iteration at ``BITS_PER_CYCLE`` 1, once in each of the four
``BITS_PER_CYCLE`` 1 builds. That iteration starts from the constant
``R_0 = 0``, which is never negative; the same source line is every other
iteration's add arm, so it cannot be excluded alone.

==============================  ==============================  ==================================================
feature or case                 tests                           cover points (checker)
==============================  ==============================  ==================================================
back-pressure: a stall, held    random handshakes,              ``c_stall``, ``c_stall_held``,
for ``LATENCY`` cycles, then    back-pressure diagram, stalls   ``c_stall_released``, ``c_offer_waited``,
released; an offer waiting for  at every stage, corner values   ``c_transfer_both`` (io); ``c_result_held`` (fix)
``in_ready``; a transfer on     held
both sides
the output buffer: a result     random handshakes,              ``c_skid_filled``, ``c_skid_released``,
into the skid entry, the skid   back-pressure diagram,          ``c_buffer_full_held``,
entry moving to the first, the  throughput after back-pressure  ``c_through_taken_first``,
buffer full and held, a result                                  ``c_bubble_vanished`` (fix)
into a first entry taken in
the same cycle, a bubble
vanishing at a held output
a stall at every stage          stalls at every stage, random   ``c_stall_full``, ``c_stall_with_bubbles``,
                                handshakes                      ``c_stall_empty_stages``,
                                                                ``c_stall_every_stage_valid``,
                                                                ``c_stall_every_stage_bubble`` (pipe);
                                                                ``c_stage_held`` (stage)
a bubble after a result         every test                      ``c_bubble_after_result`` (fix)
radicand 0, 1 and all ones      every radicand, corner values,  ``c_radicand_zero``, ``c_radicand_one``,
                                corner values held              ``c_radicand_max`` (io)
squares, one below and one      every radicand, corner values,  ``c_square``, ``c_square_minus_one``,
above                           corner values held              ``c_square_plus_one`` (io)
remainder at its maximum        corner values held (at every    ``c_remainder_max`` (io)
``2*root``                      ``FRAC_BITS``), every radicand
final correction applied and    every test                      ``c_correction``, ``c_no_correction`` (fix)
not
partial remainder at either     every radicand, random values   ``c_rem_at_upper_bound``,
end of ``-(2Q+1) .. 2Q``, of                                    ``c_rem_at_lower_bound``, ``c_rem_negative``,
either sign                                                     ``c_rem_non_negative`` (stage)
reset with radicands in         reset in mid-stream, reset in   ``c_reset_in_flight``, ``c_reset_in_stall`` (io)
flight, and during a stall      flight
upstream violation: offer       protocol violations             ``c_offer_withdrawn``,
withdrawn, radicand or tag                                      ``c_offer_radicand_changed``,
changed before ``in_ready``                                     ``c_offer_tag_changed`` (io)
each parameter set's corner:    every build: every radicand at  ``c_max_bits_per_cycle_1``,
the all-ones radicand at each   16, corner values at 32 and     ``c_max_bits_per_cycle_2``,
``BITS_PER_CYCLE``, at          64, corner values held          ``c_max_bits_per_cycle_4``, ``c_max_integer``,
``FRAC_BITS`` 0 and 4, at                                       ``c_max_fraction``, ``c_max_width_16``,
``RADICAND_W`` 16, 32 and 64                                    ``c_max_width_32``, ``c_max_width_64`` (io)
==============================  ==============================  ==================================================

Checkers: io is ``sq_io_chk``, pipe ``sq_pipe_chk``, stage ``sq_stage_chk``
(one point over every stage of every build), fix ``sq_fix_chk``. A result
is handed over in a cycle with ``out_valid`` and ``out_ready`` high; the
value points look at the radicand of that result, whose integer root is
``out_root`` without its ``FRAC_BITS`` fraction bits, so squares and their
neighbours are found at every ``FRAC_BITS``. A stall is a cycle with
``out_valid`` high and ``out_ready`` low. The two "every stage" points are
reached when, since the last reset, each stage has held a radicand (or a
bubble) in some stall. A reset falls in flight when ``rst_n`` is sampled high
with a radicand accepted and not yet handed over, and low at the next edge.
The upstream violations are covered at the falling edge of the violating
cycle, since the hold assertion stops the simulation at the next rising
edge. Each corner point exists in every build and can be hit only in
builds with its parameter value, so a value that no build tests shows as
never hit.

Formal proofs
=============

``make formal-isqrt`` proves with SymbiYosys in prove mode (k-induction,
``smtbmc yices``, depth 8), from the harness
``tests/isqrt/formal/sq_formal_block.sv`` (``sq_block.sby``), at
``RADICAND_W`` 8, where the solver finishes: tasks ``w8_b1``, ``w8_b2`` and
``w8_b4`` (``BITS_PER_CYCLE`` 1, 2, 4: four, two and one stages) and
``w8_f2_b2`` (``FRAC_BITS`` 2). Reset in the first cycle; the upstream keeps
its offers (the upstream obligation is assumed, not proved). Each task must
end PASS within its 60 s limit.

=========================================  ====================================  ==========================================
property                                   harness assertion                     bound checker assertions
=========================================  ====================================  ==========================================
``out_valid`` holds with its result until  ``a_out_held``                        sq_io_chk: ``out_valid_held``
``out_ready``
``in_ready`` and ``out_valid`` low in      ``a_reset_quiet``                     sq_io_chk: ``reset_quiet``
reset
``in_ready`` high exactly when the buffer  ``a_ready_rule``                      sq_io_chk: ``ready_rule``,
holds fewer than two results, low in the                                         ``ready_first_cycle_low``; sq_fix_chk:
release cycle                                                                    ``advance_rule``
no result created or lost: what the block  ``a_none_created_or_lost``,           sq_io_chk: ``none_lost``,
holds is accepted minus taken, at most     ``a_in_flight_bound``                 ``none_created``; sq_fix_chk:
``LATENCY + 1``                                                                  ``buffer_fill``
any accepted radicand, once the results    ``a_watched_in_turn_and_exact``       sq_io_chk: ``result_tag``,
ahead of it are taken, is on the outputs                                         ``result_value``,
with its tag, ``root**2 <= X``,                                                  ``remainder_in_range``
``X < (root+1)**2`` and
``rem = X - root**2``
=========================================  ====================================  ==========================================

The watched radicand is any one: a free input picks the radicand accepted
in its cycle, and the harness follows it through the stages and the buffer,
so order, tags and the exact result hold for every radicand.

Implementation
==============

sky130hd, one clock at 50 MHz (20 ns period), slow (ss, 100 C, 1.60 V)
and fast (ff, -40 C, 1.95 V) corners, ``sky130_fd_sc_hd__buf_4`` driving
every input and 15 fF on every output (``flow/isqrt/``). Every port but
``clk`` has a maximum delay for setup and a minimum delay for hold:

======================  ===========  ==========  ==================================
ports                   setup (max)  hold (min)  reason of the minimum
======================  ===========  ==========  ==================================
every input, ``rst_n``  6 ns         0 ns        the drivers' minimum
included                                         clock-to-output, not known
                                                 (neighbours not named)
every output            6 ns         -0.901 ns   minus the largest hold requirement
                                                 of sky130hd's rising-edge
                                                 flip-flops (``dfstp_2``, slow
                                                 corner; 0.039 ns at the fast
                                                 corner)
======================  ===========  ==========  ==================================

No path runs from an input port to an output port;
``out_ready`` has the remaining 70 % to the buffer's control and data
enables. The critical path is a stage: ``BITS_PER_CYCLE`` dependent
add/subtracts of up to ``PART_REM_W`` bits, each waiting for the sign of
the one before. The 50 MHz target applies at the defaults, where the
layout run is made; other parameter sets (the longest stage is
``BITS_PER_CYCLE`` 4 at ``RADICAND_W`` 64) are not timed.

The flow repairs hold to a margin of 0.1 ns (``HOLD_SLACK_MARGIN``), which
covers the change from the estimated parasitics of the repair to the routed
ones.

One layout run at the defaults, ``make pnr-isqrt``:

================================  ============================================
figure                            value
================================  ============================================
``flow/pnr_check.py``             PASS
routed nets                       2,034, none unrouted
router DRC violations             0
setup slack, slow / fast          +7.888 ns / +12.315 ns
hold slack, slow / fast           +0.761 ns / +0.116 ns
cells (without fill cells)        2,661, of them 782 tap cells and 213 delay
                                  cells
flops                             429 (11 with reset; 418 without, with
                                  enable: the pipeline and buffer data)
worst setup path, slow            ``u_pipe.gen_stage[7].u_stage.stage_next_partial_k[71]$_DFFE_PP_/Q``
                                  ->
                                  ``u_pipe.gen_stage[8].u_stage.stage_next_partial_k[72]$_DFFE_PP_/D``
worst setup path, fast            ``u_fix.out_valid$_DFFE_PN0P_/Q`` ->
                                  ``out_valid``
================================  ============================================

The worst setup path at the slow corner is a stage, register to register;
at the fast corner it is ``out_valid``'s flop to its port. The routed
netlist passes ``make gate-isqrt`` (from X through reset, and results
against ``math.isqrt``).

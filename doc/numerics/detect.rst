Decision feedback and list detection
------------------------------------

In decision-feedback and Chase modes each vector is detected as a list of candidates, following the B-Chase detector of the first reference document (Chapter 5, Section 5.2). The first detection stage lists the ``q`` points of its layer's constellation nearest to the combiner output. Each candidate then runs decision feedback through the remaining stages, slicing every layer on its own constellation and adding that layer's stage metric to its cost. The LLRs are max-log differences over the list. Decision-feedback mode is the case ``q = 1``. Every rule below is defined on integers, so a bit-accurate model and the datapath agree exactly. LMMSE vectors are not affected and keep the LLRs of the LMMSE section.

Inputs
~~~~~~

A vector is detected with the record of its group. ``L`` is the group record's ``layers``, taken as ``Lmax`` if larger. Stage ``s`` detects natural layer ``n_s = perm[s]``, whose layer record gives its modulation code, ``w_m`` and ``w_s``, and it runs when ``s < L`` and ``n_s < Lmax``. A stage that does not run leaves the cost unchanged and takes the decision 0 in later cancellations. When stage 0 does not run, every LLR of the vector is 0. The mode is the group record's ``mode``. Mode 1 is decision feedback, mode 2 is Chase, and any other value is treated as LMMSE.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Symbol
     - Integer and value
   * - ``z_n``
     - Combiner output of natural layer ``n``, complex with 19-bit parts, 12 fraction bits.
   * - ``fb_st``
     - Entry ``t`` of feedback row ``s``, complex with 18-bit parts, for ``t < s``. Entry ``s`` holds the energy weight ``v_m``, ``v_sh`` of the stage, and entries ``t > s`` are ignored.
   * - ``s_B``
     - ``feedback_shift`` of the group record, 8-bit signed.
   * - ``p_s``
     - Bits per dimension of stage ``s``: 1, 2, 3 or 4 for codes 1 to 4. A stage whose code is not 1 to 4 is detected as QPSK (``p_s = 1``) and its layer carries no bits.
   * - ``S``
     - ``LLR_SCALE``, 12-bit unsigned.

The levels of stage ``s`` are the odd integers from ``-(2^p_s - 1)`` to ``2^p_s - 1``, and a point ``x`` has a level as its real part ``x_I`` and as its imaginary part ``x_Q``. The value of bit ``j`` (0 to ``p - 1``) of a dimension with level ``a`` follows TS 38.211 Section 5.1. ``β_0(a)`` is 1 when ``a < 0``. With ``t_1 = |a|``, for ``j >= 1`` ``β_j(a)`` is 1 when ``t_j > 2^(p-j)``, and ``t_(j+1) = |t_j - 2^(p-j)|``. Bit ``i`` of a layer's symbol is bit ``j = i div 2`` of its real part for even ``i`` and of its imaginary part for odd ``i``.

Listing
~~~~~~~

Stage 0 takes ``u_0 = z_(n_0)`` without cancellation. The squared distance of a point ``x`` is

``δ(x) = (Re u_0 - 4096 x_I)^2 + (Im u_0 - 4096 x_Q)^2``

in units of ``2^-24``, exactly. The list size is ``q = 1`` in decision-feedback mode. In Chase mode ``q`` is the group record's ``list_size``, taken as 1 when it is 0 and as 8 when it is larger, and capped at the constellation size ``2^(2 p_0)`` of stage 0. The list holds the ``q`` points with the least ``δ``, nearest first. Points of equal ``δ`` are ordered by the smaller ``x_I``, then by the smaller ``x_Q``. Candidate ``k`` (0 to ``q - 1``) starts from the ``k``-th point of the list as its stage-0 decision ``x̂_(k,0)``.

Cancellation and slicing
~~~~~~~~~~~~~~~~~~~~~~~~

For ``s = 1 .. L-1``, candidate ``k`` cancels its own earlier decisions. The sum is exact and complex:

``P = sum over t < s of fb_st * x̂_(k,t)``

It is brought to the 12 fraction bits of ``z`` with ``h = 4 - s_B``. The term is ``c = rnd(P, h)`` for ``h >= 0`` and ``c = P * 2^-h`` for ``h < 0``. Then

``u_s = sat_19(z_(n_s) - c)``

part by part, with ``c`` exact before the subtraction. Each part of ``u_s`` is sliced to the nearest level, ties to the smaller level, and clamped to the constellation:

``x̂ = min(2^p - 1, max(-(2^p - 1), 2 * ceil(v / 8192) - 1))``

for a part ``v`` of ``u_s``. Since ``2 * ceil(v / 8192) - 1`` is ``2 * floor((v + 8191) / 8192) - 1``, a value on a decision boundary goes to the lower level, which matches the listing rule, so a list of one point equals the sliced stage-0 decision.

Stage metric and cost
~~~~~~~~~~~~~~~~~~~~~

Stage ``s`` adds to the cost of candidate ``k`` its metric

``m = rnd(w_m * E, w_s + 14) - rnd(v_m * U, v_sh + 14)``

with ``E = (Re u_s - 4096 x̂_I)^2 + (Im u_s - 4096 x̂_Q)^2`` and ``U = (Re u_s)^2 + (Im u_s)^2``, both exact in units of ``2^-24``. ``w_m`` and ``w_s`` are the LLR weight of layer ``n_s``, and ``v_m`` and ``v_sh`` are the stage's energy weight from entry ``s`` of feedback row ``s`` (bits 15:0 and 21:16 of its field). At stage 0, ``E = δ(x̂_(k,0))`` and ``U`` is the energy of ``z_(n_0)``, the same for every candidate. ``m`` is the stage metric ``w |u - x̂|^2 - v |u|^2`` in units of ``2^-10``. No part of ``u - 4096 x̂`` needs more than 20 bits, because ``u`` is saturated to 19.

The cost is a signed 27-bit integer with 10 fraction bits, in natural-log LLR units, and may be negative. It starts at 0 before stage 0, and each stage sets ``C = max(-2^26, min(2^26 - 1, C + m))`` with ``C + m`` exact. A candidate counts once in ``DETECT_SAT`` when any part of its ``u_s`` saturated or ``C + m`` fell outside that range at any stage. Only candidates ``k < q`` of vectors that are not erased count, so a vector adds at most 8.

LLRs
~~~~

The best candidate has the least cost, and among equal costs the lowest ``k``. Each bit of natural layer ``n < L`` is taken from the stage ``s`` of the layer, the lowest ``s < L`` with ``n_s = n``. A layer with no such stage, a layer at or above ``L`` and a layer whose code is not 1 to 4 carry no bits. For bit ``i`` of the layer, ``C0`` and ``C1`` are the least costs over candidates ``k < q`` whose decision ``x̂_(k,s)`` has the bit at 0 and at 1. When both exist,

``P = sat_24(rnd((C1 - C0) * S, 18))``

which is positive for bit value 0 like the LMMSE LLRs. When one of them does not exist, the bit has no counter-hypothesis in the list and takes the fallback. Let ``x̂`` be the decision of the best candidate at stage ``s``, ``a`` its level in the bit's dimension, ``v`` the same part of the best candidate's ``u_s``, and ``β = β_j(a)``. The counter level ``a'`` is the level of the dimension with ``β_j(a') ≠ β`` that is nearest to ``v``. Replacing ``a`` by ``a'`` changes the stage metric by ``w Δ``, where

``Δ = (v - 4096 a')^2 - (v - 4096 a)^2``

exactly, in units of ``2^-24``. Both points share ``u_s``, so the energy term does not change. The counter cost is the best candidate's cost plus ``w Δ``, carried without rounding or saturation, so the LLR is ``±w Δ`` and is rounded once:

``P = sat_24(rnd(σ * Δ * w_m * S, 32 + w_s))``

with ``σ = 1`` for ``β = 0`` and ``σ = -1`` for ``β = 1``. ``Δ`` is never negative. For stages that slice, ``a`` is the nearest level to ``v``, so the fallback equals the LMMSE LLR of ``v`` with the weight of the layer. In decision-feedback mode every bit takes the fallback.

In both cases ``P`` is the 24-bit pre-clip LLR of the LMMSE section and the output is ``LLR = sat_8(P)``. Each LLR with ``P`` outside the 8-bit range counts once in ``LLR_CLIP``. Bits that a layer does not carry are 0 and count nothing. An erased vector gives ``LLR = 0`` for every bit and counts nothing in ``LLR_CLIP`` or ``DETECT_SAT``.

Datapath
~~~~~~~~

``ilm_chase`` sits between the combiner and ``ilm_llr``. LMMSE vectors pass through it with the same latency as the others, and every candidate slot runs whatever ``q`` is, so the work per vector does not depend on the data or the mode.

Stage 0 lists the candidates once per vector. It ranks the levels of each dimension by distance from ``u_0``, forms the 20 points whose ranks ``(i, j)`` satisfy ``(i + 1)(j + 1) <= 8``, which always contain the eight nearest, and orders them by ``(δ, x_I, x_Q)`` with a comparator per pair. It then issues the list two candidates per cycle. Each of the ``Lmax - 1`` further stages takes two candidates per cycle, so the eight candidates of a vector pass every stage in the four-cycle vector period. A stage needs its decision four cycles after its input, because the next stage cancels with it, while the stage metric and the cost follow ten cycles behind the decisions. The first pair of a vector reaches ``ilm_llr`` ``10 + 4 (Lmax - 1) + 10`` cycles after the combiner output, 48 in the reference configuration. The multipliers per cycle are set by that work:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Section
     - Multipliers
   * - Stage ``s >= 1``, per candidate lane
     - ``4s`` products of an 18-bit term by a 5-bit level, four 20-bit squares, and four products of up to 20 by 16 bits for the two weights
   * - Stage 0
     - 16 squares of 20 bits for the ranked levels and two for the energy, per lane two products of up to 20 by 16 bits for the LLR weight, and two per vector for the energy weight
   * - ``ilm_llr``, per bit lane
     - one product of a distance or cost term by the weight, in two halves, as in LMMSE mode

The terms of a group are read once through the weight store's port (``WsReadChase``), feedback region first and record region second, the second asked for as soon as the first is granted. The read of the next group is asked for one cycle after the first vector of a group is admitted, and the read of a slot's first group at the start of the slot, so a fill of 35 words at 16 layers ends within that group's 48 cycles. The record words come from the read that also serves the combiner when the two record requests meet, as described under the weight store's read port. Each word is written as it arrives into one of a few numbered slots of every stage's buffer and of the output record (three at 4 and 8 layers, four at 16), and a fill takes a slot that no vector in flight still reads. A group's first vector takes the slot of its group as it enters the detector, and every later vector of the group keeps that slot. A slot stays in use for 32, 48 or 80 cycles (4, 8 and 16 layers) after the last vector of its group enters, which covers the pipeline, and a fill waits while no slot is free. The output buffer hands the layer records, mode, layer count and order of the vector's slot to ``ilm_llr`` with each vector, so ``ilm_llr`` does not read the weight store. A group's first vector is admitted only when the detector's entry holds its terms.

``ilm_llr`` gathers the four pairs of a vector, orders the candidates by cost, and for each bit takes the first candidate in that order whose bit differs from the best one as the counter-hypothesis. The fallback uses the LMMSE PAM distances of the best candidate's ``u``, less the distance change between the nearest level and the best candidate's level in the list layer of Chase vectors.

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Figure
     - Value
     - Measured by
   * - Vector interval at line rate, group change every 48 cycles, store port shared round robin with the combiner's filter and record reads (32 and 2 words per group in the reference configuration), two cycles of read latency
     - 4.000 cycles
     - ``make test-chase``
   * - Input wait at the top level, reference configuration, LMMSE slot of one-PRB groups at line rate
     - 0 cycles per slot
     - ``make test-top-ref`` (``per_prb_line_rate``)
   * - Input wait at the top level, reference configuration, decision-feedback and Chase slots of one-PRB groups at line rate
     - 0 cycles per slot
     - ``make test-top-ref`` (``detect_per_prb_line_rate``, ``ref_full_slot``)

The specification's limit is one vector every 4 cycles with no input wait inside a slot.

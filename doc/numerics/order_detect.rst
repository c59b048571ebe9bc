Order unit in decision-feedback and Chase modes
-----------------------------------------------

In decision-feedback and Chase modes ``ilm_order`` turns one QR result into the BLAST-ordered MMSE decision-feedback terms of the first reference document (Signal Detection Strategies and Algorithms for Multiple-Input Multiple-Output Channels, Section 3.4 and Figure 3-4). The rows of the triangular inverse, scaled by the noise level and corrected for the orthogonality of ``Q̂1``, are sorted by a modified Gram-Schmidt pass that takes the row of least remaining norm at each step. This post-sort gives the detection order, the MSE ``σ^2 / d_ss^2`` of every stage, the front-end filter ``F = D^-1 Θ^H Q1^H`` and the unit lower-triangular feedback matrix. In Chase mode the first stage is the list layer, chosen by Selection Algorithm #1 of the same document (Section 5.2.3, equation 5-9), and the remaining stages follow in BLAST order.

The definitions of the LMMSE section hold here unless this section says otherwise: ``L``, ``P``, ``rnd``, ``rsqrt``, the inputs ``ρ``, ``u``, ``f``, ``κ``, ``σ̂``, ``E`` and ``perm``, the constants ``c_M``, ``K_M``, ``k_M``, ``V_M`` and ``v_M``, and the triangular inverse ``t``, its normalized rows ``τ`` with scales ``h_k``, the scaled rows ``ζ`` and the correction ``D``, all bit for bit. ``bitlen`` is defined in the QR lane section. Every sum is exact. ``sat`` and ``rnd`` act on each part of a complex value, and each part that a ``sat`` clamps counts one saturation.

The modes are those of the job's ``mode`` field: 1 is decision feedback and 2 is Chase. The value 3, which the scheduler never sends, is processed as LMMSE. A job is singular when it is singular in LMMSE mode or when ``σ̂ = 0``. A singular job writes zero filter coefficients, zero feedback terms, ``s_F = 0``, ``s_B = 0`` and zero weights, takes ``perm`` as received for its stage order and counts nothing.

Scaled and corrected rows
~~~~~~~~~~~~~~~~~~~~~~~~~

The sort works on ``Z = ŝ R̂^-1``, whose row ``k`` has squared norm ``MSE_k`` and belongs to natural layer ``perm[k]``. Its integer form is ``ζ`` of the correction step, with ``ζ_ja = 0`` for ``a < j``, so that ``Z_ja ≈ ζ_ja * 2^-22``. The same correction as in LMMSE mode is applied to these rows, for every row ``k < L`` and every column ``b < L``:

* ``y_kb = sum over j = k .. L-1 of ζ_kj * D_jb``.
* ``ω_kb = sat_24(ζ_kb - rnd(y_kb, 24))``.

``ω`` keeps 22 fraction bits. The LMMSE rows ``τ'``, MSE, weights and row gains are not formed in these modes.

Post-sort
~~~~~~~~~

The post-sort runs ``L`` steps on the working rows ``ω_j`` (``L`` complex entries each) and on feedback rows ``ξ_j`` of 32-bit complex integers with 16 fraction bits, which start as ``ξ_jj = 2^16`` and zero elsewhere. ``J`` is the set of rows not yet taken, all ``j < L`` at the start. Step ``s`` does the following.

1. For every ``j`` in ``J``, ``n_j = sum over b < L of Re(ω_jb)^2 + Im(ω_jb)^2`` from the current entries.
2. The pivot ``p_s`` is the row of ``J`` with the least ``n_j``, and ties go to the lowest row index ``j``. In Chase mode with a list size of 2 or more, step 0 instead takes the selected row ``k*`` of the list-layer selection below. ``p_s`` leaves ``J``.
3. The stage's MSE in units of ``2^-32`` is ``μ_s = min(2^32, rnd(n_(p_s), 12))``.
4. If ``J`` is not empty and ``n_(p_s) > 0``, the remaining rows are projected off the pivot row. With ``(m, e) = rsqrt(n_(p_s))`` and ``ι = rnd(m * m, 24)``, for every ``j`` in ``J``::

       d_j = sum over b < L of ω_jb * conj(ω_(p_s)b)
       x_j = d_j * ι
       β_j = bitlen(max(|Re x_j|, |Im x_j|))
       c_j = rnd(x_j, max(0, β_j - 22))
       s_j = 22 - 2e - max(0, β_j - 22)

   A negative ``s_j`` is replaced by 0 and counts one saturation. Then, for every ``b < L``::

       ω_jb = sat_24(ω_jb - rnd(ω_(p_s)b * c_j, s_j))
       ξ_jb = sat_32(ξ_jb - rnd(ξ_(p_s)b * c_j, s_j))

``c_j * 2^-s_j`` approximates ``d_j / n_(p_s)``, exactly as the projection coefficient of the QR lane. Stage ``s`` detects natural layer ``o[s] = perm[p_s]``. Its residual row ``ω^s`` and feedback row ``ξ^s`` are row ``p_s`` of ``ω`` and ``ξ`` as they stand when it is taken, since no later step changes them.

Write the extended channel in stage order as ``Q' Λ``, with ``Λ`` lower triangular and ``Δ = diag(d_ss)`` its diagonal (the ``D`` of the reference document's ``F = D^-1 Θ^H Q1^H``, not the correction ``D`` above), and ``Θ`` the unitary matrix whose column ``s`` is the conjugate of the normalized residual row of stage ``s``. In exact arithmetic ``ω^s = ŝ * (row s of Δ^-1 Θ^H)``, so the filter row of stage ``s`` is ``ω^s Q̂1^H / ŝ``, and ``ξ^s`` holds row ``s`` of the unit lower-triangular feedback matrix ``M = Δ^-1 Λ`` at the columns ``p_t``, so ``M_st = ξ^s_(p_t) * 2^-16`` for ``t < s``. ``ξ^s`` is zero at the columns of later stages.

Stages
~~~~~~

Stage ``s`` takes the modulation code ``job.layer_code[o[s]]`` and its constants. ``μ_s`` stands for ``σ^2 / d_ss^2``, the MSE of the stage, and ``d_s = 2^32 - μ_s`` for ``1 - σ^2 / d_ss^2``. A stage is dead when its code is not 1 to 4 or when ``d_s < 2^24``. The bound keeps the unbiasing factor ``d_ss^2 / (d_ss^2 - σ^2) = 2^32 / d_s`` at 256 or less. A dead stage gets a zero filter row, zero feedback terms in its own word and zero terms ``fb_us`` in the words of every later stage ``u``, and ``w_m = 0``, ``w_s = 0``. It still takes part in the post-sort.

For each live stage, the LLR weight ``w = (d_ss^2 - σ^2) / (σ^2 c_M) = d_s / (μ_s c_M)`` and the stage gain ``g_s`` with exponent ``b_s``, which together stand for ``sqrt(c_M) d_ss^2 / (d_ss^2 - σ^2)``, are formed from ``μ_s`` and ``d_s`` by the steps of the LLR weight and unbiased row gain of the LMMSE section, with ``μ_s`` and ``d_s`` in place of ``μ_k`` and ``d_k``. A live ``w_m`` clamped to ``2^16 - 1`` counts once.

The stage's energy weight ``v = (1 - σ^2 / d_ss^2) / c_M`` of the stage metric is ``v = v_m * 2^-v_sh``, formed from ``e_s = d_s * V_M`` (exact), which stands for ``v * 2^(32 + v_M)``. ``v_sh`` is the largest ``h`` in 0 to 63 for which ``v_m(h) = rnd(e_s, 32 + v_M - h)`` is below ``2^16``, and ``v_m = v_m(h)``. Since ``v`` is below 1, ``v_m(0)`` is always below ``2^16`` and nothing clamps. A dead stage has ``v_m = 0`` and ``v_sh = 0``.

Filter
~~~~~~

The job's reciprocal noise level is ``(β_σ, b_σ) = rsqrt(σ̂^2)``, so that ``1/ŝ ≈ β_σ * 2^(b_σ)``. For every live stage ``s`` and every port ``p`` (0 to ``P-1``):

* ``G_s = rnd(g_s * β_σ, 24)``.
* ``acc_sp = sum over j = 0 .. L-1 of ω^s_j * conj(κ_pj)``.
* ``v_sp = rnd(acc_sp, 23)``.
* ``φ_sp = rnd(v_sp * G_s, 20)``, which fits in 33 bits up to 8 layers and in 34 bits at 16 layers.

``F_sp = φ_sp * 2^(c_s)`` in grid units per unit of ``y``, with ``c_s = 2 b_s + 56 - k_M - E + b_σ``, where ``k_M`` is that of the stage's own modulation. This is ``sqrt(c_M) d_ss^2 / (d_ss^2 - σ^2) * (Δ^-1 Θ^H Q̂1^H)_sp * 2^-E``, the unbiased front-end output of stage ``s`` in its grid units.

The filter shift ``s_F`` and the coefficients ``f`` follow from ``φ`` and ``c_s`` by the rule of the LMMSE section, with live stages in place of live rows. The row of stage ``s`` is stored as the filter of natural layer ``o[s]``.

Feedback terms
~~~~~~~~~~~~~~

The unbiased feedback term of stage ``s`` on an earlier stage ``t`` in grid units is ``b_st = M_st * sqrt(c_s) d_ss^2 / (d_ss^2 - σ^2) / sqrt(c_t)``, where ``c_s`` and ``c_t`` are the ``c_M`` of the two stages. It uses the constant ``1/sqrt(c_M) ≈ J_M * 2^-j_M``, rounded to nearest:

.. list-table::
   :header-rows: 1

   * - Code
     - ``J_M``
     - ``j_M``
   * - 1 (QPSK)
     - 11863283
     - 24
   * - 2 (16QAM)
     - 10610843
     - 25
   * - 3 (64QAM)
     - 10355123
     - 26
   * - 4 (256QAM)
     - 10294030
     - 27

For every pair of live stages ``t < s``:

* ``χ_st = ξ^s_(p_t)``.
* ``a_st = rnd(χ_st * g_s, 24)``.
* ``η_st = rnd(a_st * J_(M_t), 24)``.

Then ``b_st = η_st * 2^(e_st)`` with ``e_st = 2 b_s + 66 - k_(M_s) - j_(M_t)``. For each such pair with ``m_st > 0``, where ``m_st`` is the larger of ``|Re η_st|`` and ``|Im η_st|``, the candidate exponent is ``floor(log2 m_st) + e_st``. The group's feedback shift ``s_B`` is the largest candidate, clamped to ``[-128, 127]``, which puts the largest part of ``fb`` in ``[2^16, 2^17)``. A clamped ``s_B`` counts once. If no pair has ``m_st > 0``, ``s_B = 0``. The terms are

``fb_st = sat_18(rnd(η_st, s_B - 16 - e_st))``

so that ``b_st = fb_st * 2^(s_B - 16)``. Each saturated part counts once. Every other ``fb_st`` is zero: ``t >= s``, ``s >= L``, and pairs with a dead stage.

List-layer selection
~~~~~~~~~~~~~~~~~~~~

In Chase mode with a list size ``q`` of 2 or more, the first stage is chosen by Selection Algorithm #1: the candidate row ``k`` that, when detected first with the other layers in BLAST order, maximizes the least of the stage SNRs ``γ_q^2 d_00^2 / σ^2``, ``d_11^2 / σ^2`` and so on, where ``γ_q^2`` is the SNR gain of a list of ``q`` symbols. In terms of stage MSEs this minimizes the largest of ``μ_0 / γ_q^2``, ``μ_1``, ``μ_2`` and so on. A list size above 8 is taken as 8. With a list size of 0 or 1 there is no selection, so Chase mode with ``q = 1`` gives exactly the stage order, filter, feedback terms and weights of decision-feedback mode, and the selection is also skipped when ``L = 1``.

The list gains are powers of two, ``γ_q^2 = 2^(g)``, with ``g`` from the table below. ``∞`` means a full QPSK list, which never misses the transmitted symbol, and then the first stage does not enter the maximum.

.. list-table::
   :header-rows: 1

   * - Code of the candidate's layer
     - ``q = 1``
     - 2
     - 3
     - 4 to 7
     - 8
   * - 1 (QPSK)
     - 0
     - 1
     - 2
     - ``∞``
     - ``∞``
   * - 2, 3, 4 (16QAM, 64QAM, 256QAM)
     - 0
     - 1
     - 2
     - 2
     - 3

The values come from Section 5.2.1 of the first reference document, which gives ``γ^2`` of 1, 2, 4 and ``∞`` for QPSK lists of 1 to 4, 2, 4 and 8 for 16QAM lists of 2, 3 and 8, and 4 and 8 for 64QAM lists of 4 and 8. A list size that the document does not give for a modulation takes the value of the next shorter list that the document gives for the same constellation, or failing that the value it gives for the same list size on the next smaller constellation. 256QAM takes the values of 64QAM. A layer code that is not 1 to 4 takes ``g = 0``.

The stage MSEs of each candidate come from the Schur-complement recursion on the MSE matrix ``Ψ = Z Z^H``, which gives the same pivots as the post-sort without repeating it. ``Ψ`` is formed from the corrected rows ``ω`` before the post-sort changes them, for ``i <= j < L``:

``Ψ_ij = sat_32(rnd(sum over b < L of ω_ib * conj(ω_jb), 14))``

with ``Ψ_ji = conj(Ψ_ij)``. ``Ψ`` has 30 fraction bits, and its diagonal is real. Each candidate ``k = 0 .. L-1`` runs ``L`` steps on its own copy ``W = Ψ``, with ``S`` the set of rows not yet taken, all ``j < L`` at the start. Step ``u`` does the following.

1. The pivot ``p`` is ``k`` at step 0. At later steps it is the row of ``S`` with the least ``W_jj``, and ties go to the lowest ``j``. ``p`` leaves ``S``.
2. ``π_u = max(W_pp, 1)``.
3. If ``S`` is not empty, with ``(m, e) = rsqrt(π_u)`` and ``ι = rnd(m * m, 24)``, for every ``j`` in ``S``::

       x_j = W_pj * ι
       β_j = bitlen(max(|Re x_j|, |Im x_j|))
       c_j = rnd(x_j, max(0, β_j - 22))
       s_j = max(0, 22 - 2e - max(0, β_j - 22))

   and then for every ``i <= j`` in ``S``::

       W_ij = sat_32(W_ij - rnd(W_ip * c_j, s_j))      i < j
       W_jj = sat_32(W_jj - rnd(Re(W_jp * c_j), s_j))   i = j

   with ``W_ip = conj(W_pi)``, ``W_ji = conj(W_ij)`` and the imaginary part of ``W_jj`` left at zero. All updates of a step use the values from before the step.

The candidate's metric is ``Λ_k = max(floor(π_0 / 2^g), π_1, ..., π_(L-1))``, where ``g`` is the list gain exponent for the code of natural layer ``perm[k]`` and list size ``q``, and the first term is left out when ``g`` is ``∞`` (``Λ_k = 0`` when ``L = 1``). The selected row ``k*`` is the candidate with the least ``Λ_k``, and ties go to the lowest ``k``. The list layer is ``o[0] = perm[k*]``.

Because ``Ψ`` is rounded, the BLAST order inside a candidate can differ from the order that the post-sort then finds for the chosen candidate when two norms are within rounding of each other. Only ``k*`` is taken from the selection. Saturations of ``Ψ`` and ``W`` count one each.

Weight store contents
~~~~~~~~~~~~~~~~~~~~~

A job in decision-feedback or Chase mode writes its group's filter words, then the feedback rows ``0`` to ``Lmax - 1``, then record words 0 to ``R``, each in increasing word address, with ``last`` on record word ``R``. ``R`` and the entries of a row are those of the weight store layout. A job in LMMSE mode writes its words as the LMMSE section states, and none in the feedback region.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Word
     - Content in decision-feedback and Chase modes
   * - Filter words
     - ``f`` of the stage ``s`` with ``o[s] = n``, laid out as in LMMSE mode. Natural layers ``n >= L`` and dead stages have zero coefficients.
   * - Feedback row ``s``
     - ``fb_st`` in entry ``t`` (real part in the low 18 bits of the field) for ``t < s``. Entry ``s`` holds the stage's energy weight, ``v_m`` in bits 15:0 and ``v_sh`` in bits 21:16 of its field. Every other bit is zero, and so are rows ``s >= L``.
   * - Record words 0 to ``R - 1``
     - ``ilm_layer_rec_t`` of natural layer ``n`` in entry ``n``: ``w_m`` and ``w_s`` of the stage ``s`` with ``o[s] = n``, ``ue = job.layer_ue[n]``, ``mod_code = job.layer_code[n]``, ``rsvd = 0``. Natural layers ``n >= L`` have a zero record.
   * - Record word ``R``
     - ``ilm_group_rec_t``: ``valid = 1``, ``filter_shift = s_F``, ``mode = job.mode``, ``layers = L``, ``list_size = job.list_size``, ``list_layer = o[0]``, ``perm[s] = o[s]`` for ``s < L`` and zero above, ``feedback_shift = s_B``, ``rsvd = 0``.

A singular job in these modes writes the same words with ``o = perm`` as received.

Saturation count
~~~~~~~~~~~~~~~~

A job in decision-feedback or Chase mode adds to ``WEIGHT_SAT`` one count for each saturated part of ``t``, ``τ``, ``ζ`` and ``ω`` in rows below ``L``, one for each clamped part of ``D_ab`` with ``a <= b``, one for each saturated part in the post-sort updates of ``ω`` and ``ξ`` and each replaced ``s_j``, one for each saturated part of ``Ψ`` and ``W`` in the selection, one for each ``w_m`` of a live stage clamped to ``2^16 - 1``, one each for a clamped ``s_F`` and a clamped ``s_B``, and one for each saturated part of ``f`` and ``fb``. A singular job counts nothing. The ``μ`` clamp is not counted.

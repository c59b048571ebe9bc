Order unit in LMMSE mode
------------------------

``ilm_order`` turns one QR result into the unbiased LMMSE filter and the per-layer LLR weights of one PRB group. It inverts ``R̂`` by back-substitution with the reciprocals ``1/r̂_kk`` of the QR header, takes each layer's MSE from the row norm of the inverse, and forms the filter as ``T (I - D) Q̂1^H``. The term ``D`` corrects the small loss of orthogonality that the 24-bit QR leaves in ``Q̂1``, which the filter would otherwise amplify by ``T``. Every step below is defined on integers, and every sum is exact, so the order of accumulation does not matter. Rows and columns are in sorted order until the filter is written out, where row ``k`` goes to natural layer ``perm[k]``.

In this section ``L`` is the job's layer count (``job.layers``), ``Lmax`` the configured layer count and ``P`` the configured port count. ``rnd(x, n)`` for ``n < 0`` stands for ``x * 2^-n``. ``rsqrt(x)`` is the result ``(m, e)`` of the shared reciprocal square root for the unsigned integer ``x``, so that ``m * 2^(e-23)`` approximates ``x^(-1/2)``, bit for bit as the weight engine section defines it.

Inputs
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - Symbol
     - Source
     - Integer and value
   * - ``ρ_kj``
     - R word ``k``, entry ``j``
     - Complex, 24-bit parts. ``r̂_kj = ρ_kj * 2^-19``. Only ``j > k`` is used.
   * - ``u_k``, ``f_k``
     - ``inv_r_mant[k]``, ``inv_r_exp[k]``
     - 24-bit unsigned, 8-bit signed. ``1/r̂_kk = u_k * 2^(f_k-23)``.
   * - ``κ_pk``
     - Q word ``p``, entry ``k``
     - Complex, 24-bit parts. ``q̂_pk = κ_pk * 2^-23``.
   * - ``σ̂``
     - ``sigma``
     - 24-bit unsigned. ``ŝ = σ̂ * 2^-23``.
   * - ``E``
     - ``exponent``
     - 8-bit signed.
   * - ``perm[k]``
     - ``perm``
     - Natural layer of sorted row ``k``.

Entry ``j`` of an R or Q word occupies ``data[j]``, with the real part in its low 24 bits. R rows at or above ``L`` and entries at or above ``L`` are taken as zero. The ``saturated`` flag of the header is not used here.

Every sorted row ``k < L`` takes the modulation of its natural layer, ``job.layer_code[perm[k]]``, and the constants of the table below. A row whose code is not 1 to 4 is treated as a dead row.

.. list-table::
   :header-rows: 1

   * - Code
     - ``c_M``
     - ``K_M``
     - ``k_M``
     - ``V_M``
     - ``v_M``
   * - 1 (QPSK)
     - 2
     - 11863283
     - 23
     - 8388608
     - 24
   * - 2 (16QAM)
     - 10
     - 13263554
     - 22
     - 13421773
     - 27
   * - 3 (64QAM)
     - 42
     - 13591098
     - 21
     - 12782641
     - 29
   * - 4 (256QAM)
     - 170
     - 13671758
     - 20
     - 12632257
     - 31

``K_M * 2^-k_M`` is ``sqrt(c_M)`` and ``V_M * 2^-v_M`` is ``1/c_M``, each rounded to nearest.

A job is singular when ``f_k >= 24`` for some ``k < L``. No nonzero ``r̂_kk`` has a reciprocal that large, and the QR lane reports ``r̂_kk = 0`` with ``f_k = 127``. A singular job writes zero filter coefficients, filter shift 0 and zero weights for every layer. This covers zero estimates with ``SIGMA`` programmed as 0.

Triangular inverse
~~~~~~~~~~~~~~~~~~

``T = R̂^-1`` is upper triangular. Each row ``k < L`` is held as 32-bit complex integers ``t_kj``, with ``T_kj ≈ t_kj * 2^(f_k-18)``, so every row has its own scale. The diagonal is real:

``t_kk = rnd(u_k, 5)``

The entries right of the diagonal follow in increasing ``j``, each from the entries of its own row to its left:

* ``A_kj = sum over m = k .. j-1 of t_km * ρ_mj``, exact complex.
* ``a_kj = rnd(A_kj, 19)``.
* ``t_kj = sat_32(rnd(-(a_kj * u_j), 23 - f_j))``.

Entries left of the diagonal are zero. Rows at or above ``L`` are zero. Each saturated part counts once.

The 32-bit range allows an entry at least ``2^12`` times larger than the row's diagonal before it saturates. Since ``|T_kj| <= 1/ŝ``, that ratio cannot exceed ``r̂_kk / ŝ``, so saturation needs a layer whose energy after projection is more than 72 dB above the noise (57 dB per port at 32 ports).

Row normalization
~~~~~~~~~~~~~~~~~

Each row ``k < L`` is shifted left by ``n_k``, the largest ``n`` in 0 to 12 for which every part of ``t_kj * 2^n`` over the row lies in ``[-2^31, 2^31)``, and rounded to 24 bits:

``τ_kj = sat_24(rnd(t_kj * 2^(n_k), 8))``

Then ``T_kj ≈ τ_kj * 2^(h_k)`` with ``h_k = f_k - 10 - n_k``. ``n_k`` never exceeds 12 because ``t_kk >= 2^18``. A part that rounds up to ``2^23`` saturates and counts once.

MSE and dead rows
~~~~~~~~~~~~~~~~~

The squared row norm is exact, ``N_k = sum over j of Re(τ_kj)^2 + Im(τ_kj)^2``, and is rounded to ``ñ_k = rnd(N_k, 19)``. For ``σ̂ > 0``, ``λ`` is the number of leading zeros of ``σ̂`` in 24 bits, and ``q = rnd((σ̂ * 2^λ)^2, 24)``. The MSE in units of ``2^-32`` is

``μ_k = min(2^32, rnd(q * ñ_k, 2λ - 2h_k - 29))``

and ``μ_k = 0`` when ``σ̂ = 0``. This is ``MSE_k = ŝ^2 * ||row k of T||^2`` with ``MSE_k ≈ μ_k * 2^-32``. The clamp at 1.0 is not a saturation and is not counted.

A row is dead when ``k >= L``, when its modulation code is not 1 to 4, or when ``d_k = 2^32 - μ_k`` is below ``2^24`` (``1 - MSE_k < 2^-8``, an unbiased SINR below about -24 dB). A dead row gets a zero filter row and ``w_m = 0``, ``w_s = 0``. Zero estimates give ``MSE_k`` within rounding of 1, so every row of such a job is dead and its LLRs are zero, whatever ``SIGMA`` is. The remaining steps apply to live rows only.

LLR weight
~~~~~~~~~~

The weight ``w = SINR_k / c_M = d_k / (μ_k * c_M)`` is formed from ``(α, a) = rsqrt(μ_k)``:

* ``p1 = rnd(α^2, 24)``.
* ``p2 = rnd(p1 * V_M, 24)``.
* ``p3 = d_k * p2``, exact.
* ``w = p3 * 2^X`` with ``X = 2a + 2 - v_M``.

``w_s`` is the largest ``s`` in 0 to 63 for which ``w_m(s) = rnd(p3, -(X + s))`` is below ``2^16``, and ``w_m = w_m(s)``. If ``w_m(0)`` is ``2^16`` or more, ``w_s = 0`` and ``w_m = 2^16 - 1``, counted once. ``μ_k = 0`` (``σ̂ = 0``, or an MSE below ``2^-33``) takes this path, because ``rsqrt(0)`` returns exponent 127.

Unbiased row gain
~~~~~~~~~~~~~~~~~

The row gain ``sqrt(c_M) / (1 - MSE_k)`` is formed from ``(β, b) = rsqrt(d_k)``:

* ``g1 = rnd(β^2, 24)``.
* ``g_k = rnd(g1 * K_M, 24)``.

The gain is ``g_k * 2^(2b + 34 - k_M)``. Since ``d_k >= 2^24`` the gain never exceeds ``256 * sqrt(c_M)``.

Orthogonality correction
~~~~~~~~~~~~~~~~~~~~~~~~

For an exact QR of the regularized channel, ``Q1^H Q1 + ŝ^2 T^H T = I``. The deviation

``D = Q̂1^H Q̂1 + ŝ^2 T^H T - I``

is an ``L x L`` Hermitian matrix, and the filter uses the corrected rows ``τ' = τ (I - D)``. ``D`` is formed for ``a <= b < L`` only, and the lower triangle is ``D_ba = conj(D_ab)``. Unlike the weights, the correction covers every row below ``L``, live or dead, because ``D`` depends on the whole of ``T``.

The Gram term is exact over every port:

``G_ab = sum over p = 0 .. P-1 of conj(κ_pa) * κ_pb``

with ``(Q̂1^H Q̂1)_ab = G_ab * 2^-46``.

The noise term uses the rows of ``T`` scaled by ``ŝ``. For every row ``j < L`` and column ``a >= j``:

``ζ_ja = sat_24(rnd(σ̂ * τ_ja, 1 - h_j))``

so that ``ŝ * T_ja ≈ ζ_ja * 2^-22``. A row of ``ŝ T`` has squared norm ``MSE_j``, so ``ζ`` does not saturate unless the QR result is badly wrong. Then, exact:

``H_ab = sum over j = 0 .. a of conj(ζ_ja) * ζ_jb``

with ``(ŝ^2 T^H T)_ab ≈ H_ab * 2^-44``. Both sums are combined exactly at 46 fraction bits and rounded once:

* ``e_ab = G_ab + 4 * H_ab``, less ``2^46`` when ``a = b``.
* ``D_ab = rnd(e_ab, 22)``, each part clamped to ``[-(2^23-1), 2^23-1]``.

``D`` has 24 fraction bits. The clamp is symmetric so that the conjugate of the lower triangle is always representable. A diagonal entry has a zero imaginary part because ``e_aa`` is real.

The corrected rows run over every column ``b < L``, including ``b < k``, for every row ``k < L``:

* ``x_kb = sum over j = k .. L-1 of τ_kj * D_jb``, exact complex.
* ``τ'_kb = sat_24(τ_kb - rnd(x_kb, 24))``, where ``τ_kb`` is zero for ``b < k``.

``τ'`` keeps the scale ``2^(h_k)`` of its row. The MSE, the LLR weight, the row gain and ``h_k`` are taken from ``τ``, not from ``τ'``.

Filter
~~~~~~

For every live row ``k`` and every port ``p`` (0 to ``P-1``):

* ``acc_kp = sum over j = 0 .. L-1 of τ'_kj * conj(κ_pj)``, exact complex.
* ``v_kp = rnd(acc_kp, 23)``, which fits in 29 bits up to 8 layers and in 30 bits at 16 layers.
* ``φ_kp = rnd(v_kp * g_k, 20)``, which fits in 33 bits up to 8 layers and in 34 bits at 16 layers.

``F_kp = φ_kp * 2^(c_k)`` in grid units per unit of ``y``, with ``c_k = 2b + 54 - k_M - E + h_k``. This is ``sqrt(c_M) / (1 - MSE_k) * (T (I - D) Q̂1^H)_kp * 2^-E``.

Filter shift and coefficients
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For each live row let ``m_k`` be the largest ``|Re φ_kp|`` or ``|Im φ_kp|`` over its ports. Over the live rows with ``m_k > 0``, ``B`` is the largest ``floor(log2 m_k) + c_k``. The group's filter shift is

``s_F = B - 7``, clamped to ``[-128, 127]``

which puts the largest part in ``[2^16, 2^17)``. A clamped ``s_F`` counts once. If no live row has ``m_k > 0``, ``s_F = 0``. The coefficients are

``f_kp = sat_18(rnd(φ_kp, s_F - 9 - c_k))``

and dead rows give ``f_kp = 0``. Each saturated part counts once, including the largest part when it rounds up to ``2^17``. With this ``s_F``, ``F_kp = f_kp * 2^(s_F-9)`` as the combining rule expects.

Weight store contents
~~~~~~~~~~~~~~~~~~~~~

Each job writes every word of its group's filter and record regions. Natural layer ``n`` takes sorted row ``k``, the lowest ``k < L`` with ``perm[k] = n``. A natural layer with no such row (every ``n >= L``) has zero coefficients and a zero layer record.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Word
     - Content
   * - Filter words
     - ``f`` of natural layer ``n`` and port ``p`` in entry ``n P + p``, as the weight store layout places it.
   * - Record words 0 to ``R - 1``
     - ``ilm_layer_rec_t`` of natural layer ``n`` in entry ``n``: ``w_m``, ``w_s``, ``ue = job.layer_ue[n]``, ``mod_code = job.layer_code[n]``, ``rsvd = 0``.
   * - Record word ``R``
     - ``ilm_group_rec_t``: ``valid = 1``, ``filter_shift = s_F``, ``mode`` LMMSE, ``layers = L``, ``list_size = job.list_size``, ``list_layer = 0``, ``perm`` as received, ``rsvd = 0``.

``mode`` is the mode the weights were computed for, LMMSE here. The feedback and precoder regions are not written.

Saturation count
~~~~~~~~~~~~~~~~

A job adds to ``WEIGHT_SAT`` one count for each saturated part of ``t``, ``τ``, ``ζ`` and ``τ'`` in rows below ``L``, one for each clamped part of ``D_ab`` with ``a <= b``, one for each ``w_m`` of a live row clamped to ``2^16 - 1``, one for a clamped ``s_F`` and one for each saturated part of ``f``. A dead row still counts its ``t``, ``τ``, ``ζ`` and ``τ'`` saturations. A singular job counts nothing. The ``μ`` clamp is not counted.

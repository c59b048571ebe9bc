Precoder
--------

``ilm_prec`` turns one downlink QR result into the regularized zero-forcing precoder of one PRB group. The QR lane of a downlink job loads ``conj(H)``, which is ``H_dl^H`` by reciprocity, and inserts ``sqrt(alpha)``, so its result is the sorted QR of ``[H_dl^H; sqrt(alpha) I]``. With that factorization the precoder ``W = H_dl^H (H_dl H_dl^H + alpha I)^-1`` is ``Q1 R^-H`` in sorted column order. The unit solves it by back-substitution on every port row, returns the columns to natural layer order, applies the layer amplitudes, measures the power of every port and scales the whole matrix by

``beta = min(1, sqrt(P_lim / max_m P_m))``

where ``P_m`` is the sum over layers of ``|W_ml|^2`` for port ``m``. Every step below is defined on integers and every sum is exact, so the order of accumulation does not matter.

In this section ``L`` is the job's layer count (``job.layers``), ``Lmax`` the configured layer count and ``P`` the configured port count. ``rnd``, ``sat``, ``shr`` and ``bitlen`` are as in the QR lane section, and ``rsqrt(x)`` is the result ``(m, e)`` of the reciprocal square root defined there, bit for bit. A complex product ``x * conj(y)`` is ``(Re x Re y + Im x Im y) + j (Im x Re y - Re x Im y)``, formed exactly.

Units and power limit
~~~~~~~~~~~~~~~~~~~~~

``W`` is dimensionless. The combiner sends ``sum over l of W_pl * d_l`` on port ``p``, before ``DL_SCALE``, where ``d_l`` is the layer symbol as received. ``H`` is taken as the number that the QR lane averages, in units of ``y``, so with ``alpha`` small the effective channel ``H_dl W`` is close to the identity.

``POWER_LIMIT`` (``PL``, 16-bit unsigned) sets ``P_lim = PL * 2^-16``. A port at its limit therefore sends the mean power of one layer symbol stream. This is the full-load setting: with the layer symbols at the level that suits the 16-bit format, a port at its limit uses the output format with the same headroom. The reset value 65535 is this limit less ``2^-16``. ``PL`` is the value of the slot that the job belongs to.

``ALPHA`` must satisfy the range that the QR lane section gives for ``SIGMA``, with ``sqrt(alpha)`` in place of ``sigma``. For an exact QR every entry of ``Q1 R^-H`` is then below ``1 / (2 ŝ)`` in magnitude (in units of the normalized matrix), which is what the format of ``ω`` below is built on. ``ALPHA = 0`` (plain zero forcing) is outside the range. The result is still defined, but ``ω`` then has only 7 fraction bits in the normalized units, which is far too coarse for the downlink accuracy target.

Inputs
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - Symbol
     - Source
     - Integer and value
   * - ``ρ_jk``
     - R word ``j``, entry ``k``
     - Complex, 24-bit parts. ``r̂_jk = ρ_jk * 2^-19``. Only ``k > j`` is used.
   * - ``u_j``, ``f_j``
     - ``inv_r_mant[j]``, ``inv_r_exp[j]``
     - 24-bit unsigned, 8-bit signed. ``1/r̂_jj = u_j * 2^(f_j-23)``.
   * - ``κ_pj``
     - Q word ``p``, entry ``j``
     - Complex, 24-bit parts. ``q̂_pj = κ_pj * 2^-23``.
   * - ``σ̂``
     - ``sigma``
     - 24-bit unsigned, ``ŝ = σ̂ * 2^-23``, the inserted ``sqrt(alpha)``.
   * - ``E``
     - ``exponent``
     - 8-bit signed.
   * - ``perm[k]``
     - ``perm``
     - Natural layer of sorted column ``k``.
   * - ``a_n``
     - ``job.layer_code[n]``
     - Amplitude code of natural layer ``n``, 0 to 15. ``g_n = 16 - a_n`` and the amplitude is ``g_n / 16``.
   * - ``PL``
     - ``POWER_LIMIT``
     - 16-bit unsigned.

Entry ``k`` of an R or Q word occupies ``data[k]``, with the real part in its low 24 bits. Entries at or above ``L`` are not used. The ``saturated`` flag of the header is not used here.

A job is singular when ``f_j >= 24`` for some ``j < L``. A singular job writes zero coefficients, ``s_W = 0`` and counts nothing. This covers zero estimates with ``ALPHA`` programmed as 0.

Back-substitution
~~~~~~~~~~~~~~~~~

``λ`` is the number of leading zeros of ``σ̂`` in 24 bits, and 24 when ``σ̂ = 0``. Every port row ``p < P`` is solved for ``j = L-1`` down to 0, each step using the entries of its own row that the earlier steps produced:

* ``A_pj = κ_pj * 2^(27-λ) - sum over k = j+1 .. L-1 of ω_pk * conj(ρ_jk)``, exact complex.
* ``a_pj = sat_32(shr(A_pj, 18 - f_j))``.
* ``ω_pj = sat_32(rnd(a_pj * u_j, 24))``.

``ω`` holds the sorted precoder in the normalized units of the QR result, ``(Q̂1 R̂^-H)_pj ≈ ω_pj * 2^(λ-31)``, and ``W`` in sorted column order is ``ω_pj * 2^(λ-31-E)``. The bound ``1/(2ŝ) < 2^(λ-1)`` keeps every part of ``ω`` below ``2^30`` and of ``a`` below ``2^31`` for a noise level in range. Each saturated part of ``a`` counts once. The clamp of ``ω`` never acts, because ``|a| <= 2^31`` and ``u_j < 2^24``.

Natural order and block scale
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Natural layer ``n < L`` takes sorted column ``k(n)``, the lowest ``k < L`` with ``perm[k] = n``. A natural layer with no such column, and every ``n >= L``, has zero coefficients, and it is left out of the power, the column maxima and the shift below.

The block scale comes from the largest part of ``ω`` over ``p < P`` and ``k < L``:

* ``b_ω = bitlen(max of |Re ω_pk| and |Im ω_pk|)``.
* ``z = max(0, b_ω - 21)``.
* ``ν_pk = rnd(ω_pk, z)``, whose parts lie in ``[-2^21, 2^21]``.

With ``D = z + λ - 35 - E``, the precoder with its amplitudes and before ``beta`` is ``W_pn = g_n * ν_p,k(n) * 2^D``.

Port power
~~~~~~~~~~

For every port ``m < P``, exact:

``Π_m = sum over n of g_n^2 * (Re(ν_m,k(n))^2 + Im(ν_m,k(n))^2)``

so that ``P_m = Π_m * 2^(2D)``. ``Π_m`` stays below ``2^55`` up to 8 layers and below ``2^56`` at 16 layers. ``Π_max`` is the largest ``Π_m``. For every natural layer with a source column, ``M_n`` is the largest ``|Re ν_p,k(n)|`` or ``|Im ν_p,k(n)|`` over ``p < P``, and ``Y`` is the largest ``g_n * M_n`` over those layers (0 when there is none).

Power normalization
~~~~~~~~~~~~~~~~~~~

``beta`` is held as a 25-bit unsigned mantissa ``β_m`` and the exponent ``F`` of the scaled product, so that ``W_pn = g_n * β_m * ν_p,k(n) * 2^F`` after scaling.

A port exceeds the limit when ``P_m > P_lim``. This is decided exactly on integers: the job is scaled when

``Π_max > floor(PL * 2^-(2D+16))``

where the right side is exact for ``2D + 16 <= 0``. A job that is not scaled, including every job with ``Π_max = 0``, takes ``β_m = 2^23`` and ``F = D - 23``, which is ``beta = 1``.

A scaled job forms ``beta = sqrt(PL) * Π_max^(-1/2) * 2^(-8-D)`` through one reciprocal square root of the product ``PL * Π_max``:

* ``v`` is the smallest even number at or above ``max(0, bitlen(Π_max) - 40)``.
* ``Π' = rnd(Π_max, v)``, at most ``2^40``.
* ``(m, e) = rsqrt(PL * Π')``. The argument is below ``2^56``.
* ``b = PL * m``, exact.
* ``r = max(0, bitlen(b) - 24)`` and ``β_m = rnd(b, r)``, which lies in ``[2^23, 2^24]`` for ``PL > 0``.
* ``F = r + e - 31 - v/2``.

Rounding can leave a scaled ``beta`` just above 1. When ``β_m * 2^(F-D) > 1``, compared exactly, the job takes ``β_m = 2^23`` and ``F = D - 23`` instead. This is not a saturation. ``PL = 0`` gives ``b = 0`` and ``β_m = 0``, so every coefficient of a job with any power is zero.

Precoder shift and coefficients
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For every natural layer ``n`` with a source column, ``c_n = g_n * β_m``. The largest part of the scaled products is ``X = Y * β_m``, exact. The group's precoder shift is

``s_W = bitlen(X) + F``, clamped to ``[-128, 127]``

which puts the largest part in ``[2^16, 2^17)``. A clamped ``s_W`` counts once. If ``X = 0``, ``s_W = 0``. The coefficients are

``w_pn = sat_18(shr(ν_p,k(n) * c_n, s_W - 17 - F))``

and layers without a source column give ``w_pn = 0``. Each saturated part counts once, including the largest part when it rounds up to ``2^17``. With this ``s_W``, ``W_pn = w_pn * 2^(s_W-17)`` as the weight store layout fixes.

Weight store contents
~~~~~~~~~~~~~~~~~~~~~

Each downlink job writes every word of its group's precoder region, in increasing word order, with the downlink record last. Nothing else is written.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Precoder word
     - Content
   * - ``0`` to ``Lmax P / N_w - 1``
     - ``w`` of natural layer ``n`` and port ``p`` in entry ``n P + p``, as the weight store layout places it. Zero for ``n >= L``.
   * - ``Lmax P / N_w``
     - ``ilm_dl_rec_t``: ``valid = 1``, ``precoder_shift = s_W``, ``layers = L``, ``rsvd = 0``.

Saturation count
~~~~~~~~~~~~~~~~

A job adds to ``WEIGHT_SAT`` one count for each saturated part of ``a`` in rows ``p < P`` and columns below ``L``, one for a clamped ``s_W`` and one for each saturated part of ``w``. A singular job counts nothing. Replacing a scaled ``beta`` by 1 is not counted.

Float model
~~~~~~~~~~~

The float64 model computes ``W = H_dl^H (H_dl H_dl^H + alpha I)^-1`` from the group average ``H`` and ``sqrt(alpha)`` of the ``ALPHA`` register, multiplies column ``n`` by ``g_n / 16``, forms ``P_m`` from the result and scales the whole matrix by ``beta`` as defined at the top of this section, with ``P_lim = PL * 2^-16``.

Reciprocal square root
~~~~~~~~~~~~~~~~~~~~~~

The unit has its own instance of ``ilm_rsqrt``. It makes one request per scaled job, and a request on the QR lanes' instance would take a slot that a lane's pivot step counts on, so the lane timing would depend on the downlink load.

Structure and timing
~~~~~~~~~~~~~~~~~~~~

The unit has two sections, the solver and the scaling section, and two job buffers of ``P`` by ``Lmax`` complex entries in flops. A job's Q rows are written into a free buffer as they arrive, the solver replaces them by ``ω`` in place, and the scaling section reads the buffer and writes the store words. The buffer returns to the solver when the scaling section has finished the job.

The solver has ``prec_macs`` lanes, each with one complex multiplier of 32 by 25 bits and one accumulator per row group. The ports are taken in groups of ``prec_macs`` rows, one row per lane, and in each cycle every lane runs the same operation on its row of one group: a product ``ω_pk * conj(ρ_jk)``, or the diagonal product ``a_pj * u_j`` through the same multiplier. A row of ``L`` layers takes ``L (L + 1) / 2`` operations (one of them a zero product that loads ``κ`` for the first step), so a job at 32 ports and 8 layers takes 144 operation cycles on 8 lanes. A group may start as soon as its rows are in, and the groups are served round robin among those whose operands are ready, which hides the latency of the diagonal step (six cycles from the last product of a step to its diagonal operation, five from a diagonal operation to the product that uses its result). The solver keeps the R rows and header values of two jobs, so a group moves on to the next job as soon as it has finished its rows of the current one, and jobs leave the solver in the order they came.

The scaling section handles eight entries per cycle, one store word. It runs the power pass over every column, finds ``Π_max`` eight ports a cycle, forms ``beta`` with its own reciprocal square root and a shared scalar multiplier, and then runs the write pass. The power pass and the write pass share 16 multipliers of 27 by 30 bits.

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Figure
     - Value
     - Measured by
   * - Job interval at ``L = 8``, reference configuration, back to back, sustained over 27 jobs
     - 151.2 cycles
     - ``make test-prec``
   * - Longest single interval between two jobs in those runs
     - 176 cycles
     - ``make test-prec``
   * - Job interval at ``L = 4``, implementation configuration, back to back, sustained
     - 51.0 cycles
     - ``make test-prec``

The specification's limit is 200 cycles per job.

Synthesized alone at the implementation configuration (``make synth-ilm_prec``), the unit holds 4 complex multipliers of 32 by 25 bits in the solver, 16 real multipliers of 27 by 30 bits and one of 42 by 26 bits in the scaling section, and its own reciprocal square root. Its cells and slack are given with the other units in the README.

The precoder's words and the order unit's words share the weight store's one write port through ``ilm_ws_merge``. It passes whole jobs, never interleaving the words of two jobs, and strictly in job sequence order: a job starts on whichever input offers the next sequence number, and the count returns to zero at each bank swap. Because a slot's downlink jobs come first in its job list, the precoder's jobs of a slot reach the store before its uplink jobs, and the scheduler counts retirements in the same order.


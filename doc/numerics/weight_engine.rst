QR lane
-------

A QR lane takes the estimate blocks of one PRB group, averages them into ``H``, appends the noise level to form the extended matrix ``A = [H; sigma I]`` of ``P + L`` rows and ``L`` columns, and computes its sorted QR decomposition ``A Π = Q R`` by modified Gram-Schmidt. Every quantity below is an integer, every sum is exact, and each rounding is stated where it happens, so the result does not depend on the schedule. In this section ``L`` is the job's layer count (``job.layers``, 1 to ``Lmax``), ``P`` the configured port count, ``|x|`` the absolute value of an integer, ``bitlen(x)`` the number of bits of the unsigned integer ``x`` (zero for ``x = 0``), and a complex product is ``(a + jb)(c + jd) = (ac - bd) + j(ad + bc)``, formed exactly. ``rnd`` and ``sat`` act on each part of a complex value. ``shr(x, n)`` is ``rnd(x, n)`` for ``n >= 0`` and ``x * 2^-n`` for ``n < 0``.

Load and averaging
~~~~~~~~~~~~~~~~~~

A job starts with its header beat, which carries ``job.layers`` (``L``), ``job.prb_count`` (``n``), ``job.dir`` and the noise level (``job.sigma_mant``, ``job.sigma_exp``). For an uplink job ``ilm_io`` fills the noise level from ``SIGMA``. For a downlink job it fills the same fields from ``ALPHA``, so the lane inserts ``sqrt(alpha)`` where an uplink job inserts ``sigma``, and every rule below that names ``sigma`` applies to ``sqrt(alpha)`` unchanged. The ``n`` PRB blocks of the group follow, each of ``L * P/N`` beats of ``N = max(8, P/4)`` ports. A PRB's exponent ``e`` and zero flag ``z`` are those of its first beat (column 0, beat 0). ``z`` is set only for a PRB loaded as zero estimates (MISSING). A received block is added by its exponent even when all its mantissas are zero. Data on any beat with ``zero`` set is taken as zero.

Each entry ``(i, j)`` with ``i < P`` and ``j < L`` has an accumulator ``acc_ij``, a 24-bit complex integer, and the group has one accumulator exponent ``e_acc``. Before the first block, ``acc = 0`` and ``e_acc = -32``. The blocks are added in the order they arrive. A block with ``z = 1`` changes nothing. For any other block, with estimate mantissa ``u_ij``, conjugated first when ``job.dir`` is 1 (downlink), each part of the block's contribution is::

    v_ij = rnd(K_n * u_ij, 14)

with ``K_n = 2^19`` for ``n`` equal to 1, 2 or 4, so that ``v = 32 u`` exactly, and ``K_3 = 699051``, which is ``4/3 * 2^19`` rounded. Every entry then becomes::

    acc_ij = rnd(acc_ij, e - e_acc) + v_ij          if e >= e_acc
    acc_ij = acc_ij + rnd(v_ij, e_acc - e)           if e <  e_acc

and then ``e_acc = max(e_acc, e)``. The accumulators keep 5 fraction bits below the largest block exponent, and no part can exceed ``2^22 + 2`` in magnitude, so this sum never saturates. The group average is::

    H_ij = acc_ij * 2^(e_acc - 5 - g)

in units of ``y``, where ``g`` is 0, 1 or 2 for ``n`` equal to 1, 2 or 4, and 2 for ``n = 3``. A group whose blocks all have ``z = 1`` gives ``H = 0``, and a block with ``z = 1`` counts in ``n`` as a block of zeros.

A group of 3 PRBs occurs only as the short last group of a carrier whose ``N`` is not a multiple of ``G = 4``. Its factor ``K_3`` scales each block by 4/3, to within a relative ``2^-21``, before the division by 4, so ``H`` is the mean of the three blocks. For groups of 1, 2 and 4 PRBs the division is exact.

Noise level and normalization
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The noise level is ``sigma = m_σ * 2^e_σ`` with ``m_σ = job.sigma_mant`` and ``e_σ = job.sigma_exp`` (signed). The lane picks the exponent ``E`` that brings the largest part of ``A`` to the top of the working format:

* ``t_H = e_acc - 5 - g + bitlen(m_H)``, where ``m_H`` is the largest ``|Re acc_ij|`` or ``|Im acc_ij|`` over ``i < P``, ``j < L``. It is undefined when ``m_H = 0``.
* ``t_σ = e_σ + bitlen(m_σ)``. It is undefined when ``m_σ = 0``.
* ``E`` is the larger of the defined values, and 0 when neither is defined.

The working matrix ``w`` holds 24-bit complex entries with 21 fraction bits, so ``Â = w * 2^-21`` and ``A = w * 2^(E-21)``. Its entries are::

    w_ij      = shr(acc_ij, E - e_acc + 5 + g - 21)       i < P, j < L
    ŝ_w       = shr(m_σ, E - e_σ - 21)
    w_(P+j),j = ŝ_w                                       j < L

and every other entry of rows ``P`` to ``P+L-1`` is zero. The largest part of ``w`` lies in ``[2^20, 2^21]``, where ``2^21`` is reached only by rounding. In the 23-fraction-bit formats between units ``â = 4 w`` and ``ŝ = 4 ŝ_w``, so their two lowest bits are zero. ``ŝ`` is the header's ``sigma`` and ``E`` its ``exponent``. When ``H`` and ``sigma`` are both zero, ``E = 0`` and ``w = 0``.

The column norms of the loaded matrix are exact unsigned integers over all ``P + L`` rows::

    n_j = sum_i ( (Re w_ij)^2 + (Im w_ij)^2 )

The loaded magnitudes bound them below ``2^49`` up to 40 rows and below ``2^50`` at 80 rows.

Sorted Gram-Schmidt
~~~~~~~~~~~~~~~~~~~

The lane runs ``L`` steps on the working matrix. ``J`` is the set of columns not yet taken, all ``L`` columns at the start. Step ``k`` does the following.

1. The pivot ``p = perm[k]`` is the column of ``J`` with the least ``n_j``. Ties go to the lowest column index. ``p`` leaves ``J``.
2. ``(m_k, e_k) = rsqrt(n_p)`` as defined below. The header gets ``inv_r_mant[k] = m_k`` and ``inv_r_exp[k] = sat_8(e_k + 21)``, so that ``1/r̂_kk`` is approximated by ``m_k * 2^(inv_r_exp[k] - 23)``.
3. The diagonal is ``r̂_kk = sat_24(rnd(n_p * m_k, 25 - e_k))``, real, with a zero imaginary part.
4. For every column ``j`` left in ``J``, the dot product with the unnormalized pivot column is ``d_j = sum_i conj(w_ip) * w_ij`` over all ``P + L`` rows, exact. Then::

       r̂_kj = sat_24(rnd(d_j * m_k, 25 - e_k))

5. For the same columns, the projection coefficient ``d_j / n_p`` is formed as a mantissa ``c_j`` and a shift ``s_j``::

       μ_k = rnd(m_k * m_k, 24)
       x_j = d_j * μ_k
       b_j = bitlen(max(|Re x_j|, |Im x_j|))
       c_j = rnd(x_j, max(0, b_j - 22))
       s_j = 22 - 2 e_k - max(0, b_j - 22)

   The parts of ``c_j`` lie in ``[-2^22, 2^22]``. A negative ``s_j`` is replaced by 0 and counts one saturation. It cannot occur for a noise level in the range given below.
6. Every entry of those columns, in all ``P + L`` rows, is updated from the unnormalized pivot column::

       w_ij = sat_24(w_ij - rnd(w_ip * c_j, s_j))

7. The norms ``n_j`` of the updated columns are computed again, exactly, from the stored entries as at load. Norms are never downdated by ``|r̂_kj|^2``, because ``r̂_kj`` is rounded and the downdated value can be negative or several times too large when two columns are nearly equal.
8. The pivot column is normalized for the ports' rows::

       q̂_ik = sat_24(rnd(w_ip * m_k, -e_k))        i < P

   using the pivot column as it stands at step ``k``. No later step changes it.

A step whose pivot has ``n_p = 0`` skips items 3 to 8. It returns ``m_k = 2^24 - 1`` and ``inv_r_exp[k] = 127`` from the reciprocal square root, sets row ``k`` of ``R̂`` and column ``k`` of ``Q̂1`` to zero and leaves the other columns unchanged. This happens only when ``sigma`` is zero or below the range.

Results
~~~~~~~

The result of a job leaves the lane as ``1 + L + P`` words of ``ilm_qr_word_t``, in this order, with ``last`` set on the final word:

.. list-table::
   :header-rows: 1
   :widths: 14 10 76

   * - ``kind``
     - ``row``
     - ``data[m]`` and ``header``
   * - HEADER
     - 0
     - ``data`` is zero. ``header`` carries ``job`` (from the header beat), ``exponent = E``, ``perm``, ``sigma = ŝ``, ``inv_r_mant`` and ``inv_r_exp`` per sorted position, and ``saturated``, set when the job counted any saturation.
   * - R
     - ``k`` = 0 to ``L-1``
     - ``r̂_kk`` at ``m = k``, ``r̂_k,perm[m]`` for ``k < m < L``, zero elsewhere.
   * - Q
     - ``i`` = 0 to ``P-1``
     - ``q̂_im`` for ``m < L``, zero elsewhere.

Entry ``m`` of ``data`` holds the real part in bits ``[23:0]`` and the imaginary part in bits ``[47:24]``. ``header`` is zero on R and Q words. Header entries ``perm[m]``, ``inv_r_mant[m]`` and ``inv_r_exp[m]`` for ``m >= L`` are zero.

Each part that a ``sat_24`` or ``sat_8`` above clamps counts one saturation, and so does each replaced ``s_j``. The lane adds its saturations to ``WEIGHT_SAT``.

Reciprocal square root
~~~~~~~~~~~~~~~~~~~~~~

``ilm_rsqrt`` returns ``(m, e)`` for an unsigned 56-bit integer ``v`` so that ``m * 2^(e-23)`` approximates ``v^(-1/2)``, with ``2^23 <= m < 2^24``. For ``v = 0`` it returns ``m = 2^24 - 1`` and ``e = 127``. Otherwise:

1. ``t`` is ``bitlen(v) - 1`` rounded down to an even number, so that ``x = v * 2^-t`` lies in ``[1, 4)``.
2. ``x_q = floor(v * 2^(24-t))``, a 26-bit integer in ``[2^24, 2^26)``.
3. The table index is ``i = floor(x_q / 2^15) - 512`` when ``x_q < 2^25``, and ``i = floor(x_q / 2^16)`` otherwise, so ``i`` runs from 0 to 1023. The table has 9 index bits in each of the two octaves.
4. ``T = table[i]``, a 16-bit integer. For the interval ``[x_lo, x_hi)`` of ``x`` that selects ``i``, ``table[i] = round(2^17 / (sqrt(x_lo) + sqrt(x_hi)))``, rounded half up. The generator checks that no entry is within ``10^-9`` of a tie, so double precision gives the same table.
5. One Newton step follows::

       s = rnd(T * T, 8)
       h = 3 * 2^24 - rnd(x_q * s, 24)
       y = rnd(T * h, 17)

6. ``y`` approximates ``x^(-1/2) * 2^24``. When ``2^23 <= y < 2^24``, ``m = y`` and ``e = -1 - t/2``. When ``y >= 2^24``, ``m = floor(y/2)`` and ``e = -t/2``. When ``y < 2^23``, ``m = 2y`` and ``e = -2 - t/2``.

The relative error of ``m * 2^(e-23)`` against ``v^(-1/2)`` is below ``2^-21``. The unit takes one request per cycle, serves its requesters round robin, and returns each result exactly 10 cycles after the cycle in which the request is taken, on ``rsp_valid[i]`` for requester ``i``, with the request's tag.

Accuracy
~~~~~~~~

Write ``R = r̂ * 2^-19`` and ``Q1 = q̂ * 2^-23``, with ``Π`` the permutation that has a one at row ``perm[k]`` of column ``k``. ``Q1`` is the top of the extended ``Q``. Its lower ``L`` rows are ``Q2 = (ŝ * 2^-23) Π R^-1``. For every job whose noise level lies in the range below:

* the diagonal of ``R`` is real and positive;
* every entry of ``Q^H Q - I``, with ``Q = [Q1; Q2]``, is at most ``2^-17 + 2^-18 / r_min`` in magnitude up to 40 rows and 8 columns, and at most ``2^-17 + 2^-17 / r_min`` at 80 rows and 16 columns, where ``r_min`` is the least diagonal entry of ``R``;
* every entry of ``Â Π - Q R`` is at most ``2^-17`` in magnitude;
* at every step, the norm of the pivot, recomputed in double precision along the returned order, exceeds the least norm among the columns left by at most ``2^-14``.

The second term of the first bound comes from the 19 fraction bits of ``R̂``. It dominates when two users share a channel and ``sigma`` is near the lower end of its range, where ``r_min`` approaches ``ŝ``. Since ``Q2`` is formed through ``R^-1``, that term collects the rounding of every entry of a row of ``R``, so it is doubled for 16 columns. ``make test-model`` checks the bound on every in-range job of its case list at each configuration, and on a seeded random draw of 344 jobs at 40 by 8 (case ``qr_bound_ref``). The last job of that draw (8 layers, ``sigma`` at ``2^-8`` of ``h_max``, a 5-degree spread) exceeds the 40 by 8 bound by a quarter, so that case fails and is listed as a known issue.

Lane structure and timing
~~~~~~~~~~~~~~~~~~~~~~~~~

The weight engine has ``qr_lanes`` lanes, two at the reference and implementation configurations and four at the wide one, which share one reciprocal square root. ``ilm_io`` assigns jobs to the lanes in turn in sequence order, lane 0 first after reset, whether the job's estimates arrive or are filled with zeros. Each estimate beat names its lane, and a lane takes only its own beats, so the estimate port stalls while the lane of the job at its head has no free load buffer. ``ilm_qr_route`` takes whole results from the lanes in the same turn, and therefore in job sequence order. It passes uplink results to ``ilm_order`` and downlink results to ``ilm_prec``, each through a two-word skid buffer. Results pass word by word, so a port that stalls holds back every later result of either direction.

The lane keeps two matrix buffers of ``P + Lmax`` rows by ``Lmax`` columns of 48-bit entries in flops. The load path, the array and the result port take the buffers in turn, so one job loads while the previous one is computed or drained. After the last beat of a job the load path makes a second pass over its buffer, one column at a time, in which it writes the normalized entries and computes the initial norms.

The array has ``qr_lane_macs`` complex MACs at 24 bits, which is ``Lmax`` at the reference and implementation configurations and 40 at the wide one. Row ``i`` of a buffer belongs to bank ``i mod qr_lane_macs``, and each MAC serves one bank, so an operation covers one row of every bank in one column per cycle. A step issues the dot products of the remaining columns, column by column, and then their updates in the same order. Squarers on the write path of the updates form the fresh norms. Because the next pivot is known only when the last updated column's norm is in, the array fills that gap with the normalization of finished pivots, which has priority over dot products and updates. R entries and projection coefficients come from a separate scaling pipeline.

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Figure
     - Value
     - Measured by
   * - Job interval of one lane at ``L = 8``, reference configuration, back to back
     - 366 cycles
     - ``make test-qr``
   * - Job interval of two lanes at ``L = 8``, reference configuration, back to back
     - 183 cycles on average
     - ``make test-qr``
   * - Job interval of one lane at ``L = 4``, implementation configuration, back to back
     - 93 cycles
     - ``make test-qr``
   * - Job interval of two lanes at ``L = 4``, implementation configuration, back to back
     - 46.5 cycles on average
     - ``make test-qr``
   * - Reciprocal square root latency
     - 10 cycles
     - ``make test-qr``

The specification's limit is 400 cycles per lane for a 40 by 8 job and 800 cycles per lane for an 80 by 16 job, and the weight engine's budget is one job per 200 cycles sustained at every configuration.

The lane registers the mantissa of the reciprocal square root response before it forms ``mu = rnd(m * m, 24)``, because the response comes from the shared unit with 30 % of the period already spent. The rounded square is written directly into the scale register of its buffer, so ``mu`` can be used three cycles after the response.

Synthesized at the implementation configuration (``make synth-ilm_qr``, whose cells and slack the README gives), the elaborated lane holds 122 real multipliers: 48 in the MAC array, 48 in the squarers of the load and write paths, 16 by constants in the load path, 8 in the scaling pipeline and 2 for ``mu``.

Range of the noise level
~~~~~~~~~~~~~~~~~~~~~~~~

Software must program ``SIGMA`` so that, for every PRB group of the slot, ``2^-8 <= sigma / h_max <= 2^4``, where ``h_max`` is the largest real or imaginary part of the group's averaged ``H`` in units of ``y``. The lower end keeps ``r̂_kk``, which can be as small as ``ŝ`` when two users have the same channel, at 10 significant bits or more in the 19-fraction-bit format of ``R̂``. The upper end keeps the largest part of ``H`` at 16 bits or more in the working matrix, which is the precision of the estimates themselves, when ``sigma`` sets the normalization. A group with zero estimates is exempt.

Illimani-MIMO numerics specification
====================================

Every value in the datapath and the weight engine is a two's-complement integer with a stated scale. This specification fixes each format, each rounding and saturation point, and the order of every accumulation whose result depends on it. Accumulators are exact between rounding points, so a bit-accurate model gives the same result for any schedule.

Conventions
-----------

``rnd(x, n)`` rounds an integer ``x`` right by ``n`` bits, half toward plus infinity: ``floor((x + 2^(n-1)) / 2^n)`` for ``n >= 1``, and ``x`` for ``n = 0``. ``sat_w(x)`` clamps ``x`` to ``[-2^(w-1), 2^(w-1)-1]``, and ``usat_w(x)`` to ``[0, 2^w-1]``. Complex values are rounded and saturated part by part. ``floor`` of a negative value goes toward minus infinity, so an arithmetic right shift is ``floor``.

``P`` is the configured port count and ``Lmax`` the configured layer count: 8 and 4 at the implementation configuration, 32 and 8 at the reference configuration and 64 and 16 at the wide configuration. Formats and rounding points do not depend on them. Index fields and the accumulators of exact sums do, and the section Widths of exact sums gives their widths per configuration.

Signal model
------------

The received vector of one subcarrier is ``y = H x + n``. Received samples ``y`` are 16-bit integers, as they arrive on ``s_axis_rx``. ``H`` is in the same units per unit-energy symbol: a channel-estimate mantissa ``m`` with block exponent ``e`` stands for ``m * 2^e``. Every layer symbol ``x_k`` has unit average energy. The noise ``n`` has variance ``sigma^2`` per port, with ``sigma = SIGMA.mantissa * 2^SIGMA.exponent`` in the units of ``y``.

Constellations are taken on an odd-integer grid. A layer of modulation order ``M`` has grid points with odd real and imaginary parts, and ``x_k = s / sqrt(c_M)`` for grid point ``s``, with ``c_M`` equal to 2, 10, 42 and 170 for QPSK, 16QAM, 64QAM and 256QAM. Bits map to grid points as in TS 38.211 Section 5.1: even-numbered bits ``b(0), b(2), ...`` select the real part and odd-numbered bits the imaginary part.

Formats between units
---------------------

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Quantity
     - Format
     - Meaning
   * - Received sample
     - 16-bit complex integer
     - ``y`` as received.
   * - Channel estimate
     - 16-bit complex mantissa, 6-bit signed exponent per PRB
     - ``m * 2^e``.
   * - QR exponent ``E``
     - 8-bit signed
     - The lane's extended matrix is ``A = Â * 2^E``, where ``Â`` is the normalized matrix.
   * - Normalized matrix entry ``â``
     - 24-bit complex, 23 fraction bits
     - Entries of ``Â`` lie in ``[-1, 1)`` per part.
   * - Inserted ``ŝ``
     - 24-bit unsigned, 23 fraction bits
     - The diagonal value inserted below ``H`` in ``Â``, so that ``ŝ * 2^E`` approximates ``sigma`` (uplink) or ``sqrt(alpha)`` (downlink).
   * - ``R`` entry ``r̂``
     - 24-bit complex, 19 fraction bits
     - Row ``k`` holds ``r̂_kj`` for ``j >= k`` in sorted column order, zero below the diagonal. ``r̂_kk`` is real and positive.
   * - ``1/r̂_kk``
     - 24-bit unsigned mantissa in ``[2^23, 2^24)``, 8-bit signed exponent ``f``
     - ``1/r̂_kk = mantissa * 2^(f-23)``.
   * - ``Q1`` entry ``q̂``
     - 24-bit complex, 23 fraction bits
     - Row ``i`` (port ``i``) holds ``q̂_ik`` for sorted column ``k``.
   * - Permutation
     - ``max(3, ceil(log2 Lmax))`` bits per position
     - ``perm[k]`` is the natural column (layer) at sorted position ``k``.
   * - Filter coefficient ``f``
     - 18-bit complex
     - With the group's filter shift ``s_F`` (8-bit signed), ``F_kp = f_kp * 2^(s_F-9)`` in grid units per unit of ``y``. Rows are in natural layer order and include the constellation scale ``sqrt(c_M)``.
   * - Layer output ``z``
     - 19-bit complex, 12 fraction bits
     - Unbiased estimate of the layer's grid point.
   * - LLR weight
     - 16-bit unsigned mantissa ``w_m``, 6-bit shift ``w_s``
     - ``w = w_m * 2^-w_s`` approximates ``SINR_k / c_M``.
   * - Pre-clip LLR
     - 24-bit signed
     - LLR before the 8-bit clip, in the units of the LLR.
   * - LLR
     - 8-bit signed
     - Log-likelihood ratio times ``LLR_SCALE / 256``, positive for bit value 0.

Combining
---------

For each vector and each layer ``k`` below the group's layer count, ``ilm_sfa`` forms the exact complex sum ``acc_k = sum_p f_kp * y_p`` over the ports. Since ``z`` carries 12 fraction bits and ``F_kp = f_kp * 2^(s_F-9)``, ``z_k = acc_k * 2^a`` with ``a = s_F + 3``. The output is ``z_k = sat_19(rnd(acc_k, -a))`` for ``a <= 0`` and ``z_k = sat_19(acc_k * 2^a)`` for ``a > 0``. A negative ``a`` is the normal case. Each saturated part counts once in ``SFA_SAT``.

The range of ``z`` is ``[-64, 64)`` grid units. The 12 fraction bits are set by the LLRs of layers at high SINR, because a rounding error of ``z`` reaches the LLR multiplied by the layer's weight ``w``.

Layers at or above the group's layer count give ``z_k = 0`` whatever their stored coefficients, and so does every layer of an erased vector. Neither counts in ``SFA_SAT``. The shift ``s_F`` and the layer count are the ``filter_shift`` and ``layers`` fields of the group's record.

Downlink combining
------------------

For each downlink vector of an allocated PRB, ``ilm_sfa`` precodes the layer symbols ``d_l`` of the ``s_axis_dl`` beat (16-bit complex integers, value ``l`` of the beat) with the precoder words of the PRB's group. ``L`` is the group's layer count and ``s_W`` its precoder shift, the ``layers`` and ``precoder_shift`` fields of the downlink record. The coefficient ``w_pl`` of port ``p`` and layer ``l`` is entry ``l P + p`` of the precoder region, as the weight store layout places it, so ``W_pl = w_pl * 2^(s_W-17)``.

For every port ``p`` the combiner forms the exact complex sum

``acc_p = sum over l < L of w_pl * d_l``

with ``Re(w d) = Re(w) Re(d) - Im(w) Im(d)`` and ``Im(w d) = Re(w) Im(d) + Im(w) Re(d)``. Symbols of layers at or above ``L`` are taken as zero, whatever their stored coefficients. With ``S`` the active slot's ``DL_SCALE`` (16-bit unsigned, units of ``2^-15``), the precoded sample is ``tx_p = S * 2^-15 * sum over l of W_pl * d_l = S * acc_p * 2^(s_W-32)``. Each part is computed from the exact product ``S * acc_p`` with one rounding:

* ``tx_p = sat_16(rnd(S * acc_p, 32 - s_W))`` for ``s_W <= 32``;
* ``tx_p = sat_16(S * acc_p * 2^(s_W-32))`` for ``s_W > 32``.

A right shift of 55 or more gives 0 (56 or more at 16 layers, where the sum is one bit wider), so the shift can be bounded there without changing a result. Each saturated part counts once in ``TX_CLIP``.

A subcarrier whose PRB has no downlink allocation, a vector of a zero-filled symbol and a padding vector of a short symbol give ``tx_p = 0`` on every port and count nothing in ``TX_CLIP``. ``DL_SCALE`` is the value of the active slot, which changes only at a bank swap.

LLRs in LMMSE mode
------------------

Each part of ``z_k`` is a PAM value ``t`` with ``sqrt(M)`` levels on the odd integers. For a bit ``b`` carried by that part, ``D = min (t - 4096 s)^2 over levels s with b = 1, minus min (t - 4096 s)^2 over levels s with b = 0``, computed exactly in units of ``2^-24``. With ``S = LLR_SCALE``, the pre-clip LLR is

``P = sat_24(rnd(D * w_m * S, 32 + w_s))``

and the output is ``LLR = sat_8(P)``. An LLR with ``P`` outside the 8-bit range counts once in ``LLR_CLIP``. Erased vectors give ``LLR = 0`` for every bit and count nothing.

The LLR accuracy figure of ``make accuracy`` compares ``P`` with the float64 max-log value, so a value beyond the 24-bit range counts as a miss. The largest ``|P|`` over every SNR point of its BER sweeps is 386,952 at ``LLR_SCALE`` 256, which the 24-bit word holds with a margin of more than 20, and ``make accuracy`` reports that largest value.

The modulation, ``w_m`` and ``w_s`` of layer ``k`` are the ``mod_code``, ``weight_mant`` and ``weight_shift`` fields of its layer record. A layer at or above the group's layer count carries no bits, and neither does a layer whose code is not 1 to 4. ``LLR_SCALE`` is the value of the active slot when the vector is processed, which cannot change within a slot because it changes only at a bank swap.

.. include:: numerics/weight_engine.rst

.. include:: numerics/order.rst

.. include:: numerics/order_detect.rst

.. include:: numerics/order_structure.rst

.. include:: numerics/store.rst

.. include:: numerics/detect.rst

.. include:: numerics/precoder.rst

.. include:: numerics/widths.rst

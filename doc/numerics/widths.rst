Widths of exact sums
--------------------

Every sum in this specification is exact between its rounding points, so an accumulator must hold the largest value that the formats of its operands allow. That value grows with the number of terms, which is the port count ``P``, the layer count ``Lmax`` or the ``P + Lmax`` rows of the extended matrix. The table gives the bound from the operand formats and the bits it needs in two's complement (unsigned where noted) at each configuration. A datapath may carry more bits, because no result depends on the width once the sum is exact. The rounding points, the saturating formats and the results do not change with the configuration.

.. list-table::
   :header-rows: 1
   :widths: 30 34 12 12 12

   * - Sum
     - Bound
     - 8 ports, 4 layers
     - 32 ports, 8 layers
     - 64 ports, 16 layers
   * - QR column norm ``n_j``, unsigned
     - ``(P + Lmax) * 2^47``
     - 51
     - 53
     - 54
   * - QR dot product ``d_j``, each part
     - ``(P + Lmax) * 2^47``
     - 52
     - 54
     - 55
   * - Triangular inverse ``A_kj``
     - ``(Lmax - 1) * 2^55``
     - 58
     - 59
     - 60
   * - Row norm ``N_k`` and post-sort norm ``n_j``, unsigned
     - ``Lmax * 2^47``
     - 50
     - 51
     - 52
   * - Gram term ``G_ab``
     - ``P * 2^47``
     - 52
     - 54
     - 55
   * - Noise term ``H_ab``
     - ``Lmax * 2^47``
     - 51
     - 52
     - 53
   * - Combined deviation ``e_ab``
     - ``P * 2^47 + Lmax * 2^49 + 2^46``
     - 53
     - 55
     - 56
   * - Corrections ``x_kb`` and ``y_kb``, post-sort product ``d_j``, ``Ψ`` before rounding
     - ``Lmax * 2^47``
     - 51
     - 52
     - 53
   * - Filter sum ``acc_kp`` and ``acc_sp``
     - ``Lmax * 2^47``
     - 51
     - 52
     - 53
   * - Filter row value ``v``
     - ``Lmax * 2^24``
     - 28
     - 29
     - 30
   * - Filter product ``φ``
     - ``Lmax * 2^28``
     - 32
     - 33
     - 34
   * - Combiner sum ``acc_k``
     - ``P * 2^33``
     - 38
     - 40
     - 41
   * - Downlink sum ``acc_p``
     - ``Lmax * 2^33``
     - 37
     - 38
     - 39
   * - Downlink product ``S * acc_p``
     - ``(2^16 - 1) * Lmax * 2^33``
     - 52
     - 53
     - 54
   * - Precoder back-substitution ``A_pj``
     - ``(Lmax - 1) * 2^54 + 2^50``
     - 57
     - 58
     - 59
   * - Port power ``Π_m``, unsigned
     - ``Lmax * 2^51``
     - 54
     - 55
     - 56
   * - List detector cancellation sum
     - ``(Lmax - 1) * 15 * 2^18``
     - 25
     - 26
     - 27

Note that the loaded QR matrix alone bounds ``n_j`` below ``2^49`` up to 40 rows and below ``2^50`` at 80 rows, because a loaded part is at most ``2^21``. The larger bound of the table covers the updated columns, whose parts may reach the ``sat_24`` limit. Every norm fits the 56-bit input of the reciprocal square root.

Index fields grow with the layer count as well. A sorted position, a natural layer and ``list_layer`` take ``max(3, ceil(log2 Lmax))`` bits, so the QR header's ``perm`` and the group record's ``perm`` hold 4 bits per entry at 16 layers. A layer count takes ``max(4, ceil(log2 (Lmax + 1)))`` bits, 5 at 16 layers, which widens ``layers`` in the group record and in the downlink record.

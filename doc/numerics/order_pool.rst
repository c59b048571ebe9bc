Order unit multiplier pool
--------------------------

Every complex product of ``ilm_order`` is taken in one pool of complex multipliers (``ilm_order_pool``). Each lane multiplies a 32-bit by a 26-bit complex operand and returns the exact product, with the second operand conjugated where the request asks for it, four cycles after the grant. Products are exact and every sum in this specification is exact, so the numerics do not depend on when a product is taken.

The pool has ``order_macs`` lanes in groups of ``Lmax`` lanes. The detection sections place their rows on the lowest ``order_detect_macs`` lanes, and the LMMSE sections take their groups from the top of the pool. The configuration fields set every count of the unit:

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Field
     - Reference
     - Implementation
     - Sets
   * - ``order_macs``
     - 64
     - 16
     - Pool lanes
   * - ``order_detect_macs``
     - 32
     - 16
     - Lanes of the selection, post-sort and stage requests
   * - ``order_select_engines``
     - 3
     - 3
     - Selection engines
   * - ``order_sort_engines``
     - 2
     - 2
     - Post-sort engines

The pool then has ``order_select_engines + order_sort_engines + 5`` requesters and the Q1 row store as many job slots. At ``Lmax = 4`` both lane counts are 16, so all sections share the same four groups. At ``Lmax = 8`` the reference configuration builds twice the detection lanes. The reason is given under load and schedule.

Grants
~~~~~~

Each requester uses a fixed set of groups. Every cycle the pool walks the requesters in turn, starting after the first one granted in the previous cycle, and grants every request whose groups are all still free. Requesters on disjoint groups therefore share a cycle. An LMMSE section holds its request until it is granted, counts its pipeline stages from the grant and reads its products from its own groups. The detection sections get a tag back with their products. No request waits longer than one round of the requesters (ten in both configurations).

.. list-table::
   :header-rows: 1
   :widths: 26 30 44

   * - Requester
     - Groups
     - Request
   * - Gram accumulation
     - top two
     - One phase of the upper triangle of ``conj(κ_p)^T κ_p`` for one Q1 row, ``2 Lmax`` entries per phase.
   * - Triangular inverse
     - top
     - One step ``A_kj`` of the back-substitution, or the squared norm of one row of ``τ``.
   * - Correction
     - second from the top
     - One scalar times one row, for ``ζ``, ``H`` or ``x``.
   * - Filter
     - third and fourth from the top
     - Two rows of ``τ'`` against one port of Q1.
   * - Stage section
     - group 0
     - One row of stage gains, scaled feedback terms or energy terms.
   * - Selection (three engines)
     - every base group
     - Up to ``order_macs / Lmax`` rows of ``Ψ``, coefficients or Schur updates.
   * - Post-sort (two engines)
     - every base group
     - Up to ``order_macs / Lmax`` rows of norms, dot products or row updates.

In the implementation configuration the LMMSE sections share the base groups with the detection sections. In the reference configuration they use only the added groups.

Operation counts
~~~~~~~~~~~~~~~~

The LMMSE sections run in every mode and always cover ``Lmax`` rows, so their grants per job depend only on the configuration.

.. list-table::
   :header-rows: 1
   :widths: 28 32 20 20

   * - Section
     - Grants per job
     - ``Lmax = 8``, ``P = 32``
     - ``Lmax = 4``, ``P = 8``
   * - Gram accumulation
     - ``P * ceil((Lmax + 1) / 4)``
     - 96
     - 16
   * - Triangular inverse
     - ``Lmax (Lmax - 1) / 2 + Lmax``
     - 36
     - 10
   * - Correction
     - ``Lmax (Lmax + 2)``
     - 80
     - 24
   * - Filter
     - ``P Lmax / 2``
     - 128
     - 16

The detection sections take a number of grants that depends on the data and the list size. The throughput cases of ``make test-order`` print the grants per job of every requester, and the LMMSE counts above are confirmed there. The detection sections took these grants per job (``make test-order``, list size 8):

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Section
     - Chase, ``L = 8``
     - DF, ``L = 8``
     - Chase, ``L = 4``
     - DF, ``L = 4``
   * - Stage section
     - 17.0
     - 17.0
     - 9.0
     - 9.0
   * - Selection, three engines together
     - 110.0
     - 0
     - 21.0
     - 0
   * - Post-sort, two engines together
     - 38.0
     - 38.0
     - 11.0
     - 11.0

Every grant of the selection and post-sort holds all four base groups, and a stage grant holds group 0.

Load and schedule
~~~~~~~~~~~~~~~~~

A job interval of 200 cycles offers 200 grants to each group. At ``L = 8`` in Chase mode the selection and post-sort engines hold every base group for about 150 grants per job, and the LMMSE sections need 564 group grants per job (Gram 192, inverse 36, correction 80, filter 256). Both together exceed the 800 group grants of four groups, so the LMMSE sections take four groups above the detection lanes there. The filter holds its two groups for 128 grants and the Gram accumulation its two for 96, which leaves room for the inverse (36) and the correction (80) beside the Gram accumulation. At ``L = 4`` every section fits in the four base groups.

The sections are not given fixed cycles within the interval. Their times per job vary with the mode, the layer count and, in the selection and post-sort, with the data, and the sections of one job and of the jobs around it overlap. Arbitration is therefore done per cycle over fixed groups.

Multipliers
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Multipliers
     - Reference configuration
     - Implementation configuration
   * - Pool lanes, 32 by 26 bits complex
     - 64
     - 16
   * - Row scale of the inverse (``u_scale_re``, ``u_scale_im``), real
     - 2 of 41 by 24 bits
     - 2 of 40 by 24 bits
   * - Weight datapath in the inverse and in the stage section (``u_mse`` 32 by 24, ``u_square`` 24 by 24, ``u_const`` 25 by 24, ``u_weight`` 33 by 25), real
     - 8
     - 8
   * - Row gain of the filter (``u_gain_re``, ``u_gain_im`` for two rows), real
     - 4 of 29 by 25 bits
     - 4 of 28 by 25 bits
   * - Stage energy (``u_energy``), real
     - 1 of 33 by 24 bits
     - 1 of 33 by 24 bits
   * - Post-sort coefficient mantissas (``u_coef_re``, ``u_coef_im`` in each engine), real
     - 4 of 54 by 25 bits
     - 4 of 53 by 25 bits

The specification's limit is 32 complex multipliers in the reference and 16 in the implementation configuration. The implementation configuration meets it. The reference configuration builds 64 (``order_macs``) and misses it by the four groups above the detection lanes.

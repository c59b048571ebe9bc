Order unit structure and timing
-------------------------------

``ilm_order`` is a pipeline of five steps that each hold one job: fill, front, select, sort and filter. A job passes every step in order, whatever its mode, and a step that has nothing to do for it hands it on after one or two cycles. The job's scalars travel with it in a token (``ilm_order_token_t``): the QR header, the row scales ``h_k``, the LMMSE ``μ_k``, the selected row, the stage pivots and, for each row the filter will form, its natural layer, liveness, gain, exponent and weights.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Step
     - Work
   * - fill
     - Takes the header, the R words and the Q words of a QR result, writes them to RAM, and accumulates the Gram matrix ``G`` while the Q words arrive.
   * - front
     - Triangular inverse, row normalization, ``ζ``, the noise term ``H``, the correction ``D`` and the corrected rows (``τ'`` in LMMSE mode, ``ω`` otherwise). In LMMSE mode it forms ``μ_k``, and in Chase mode with a list it forms ``Ψ``.
   * - select
     - In Chase mode with a list of two or more and ``L >= 2``, runs the Schur recursion of every candidate side by side and picks ``k*``.
   * - sort
     - The post-sort, with the stage rows, feedback rows and ``μ_s``, in the detection modes. In every mode the per-row weights, gains and exponents.
   * - filter
     - The filter ``φ`` of every live row and port, ``s_F`` and ``f``, the feedback terms with ``s_B``, the records, and the weight-store words of the job in order.

Rows that one step writes and a later step reads sit in ``ilm_ram_1r1w`` wrappers, each written by one step and read by one step, so no two steps meet on a port. Each RAM is a ring of job slots. The writer and the reader advance their own slot counters once per job, for every job, so a job finds its rows in the slot its writer used. A step keeps its own working rows (the triangular inverse, the candidates of the selection, the rows of the post-sort and ``φ``) in wrappers of its own, and registers hold only the rows in use.

.. list-table::
   :header-rows: 1
   :widths: 12 12 12 12 52

   * - RAM
     - Writer
     - Reader
     - Slots
     - Word
   * - q
     - fill
     - filter
     - 5
     - Row ``p`` of ``Q̂1``, 24-bit parts.
   * - r and gram
     - fill
     - front
     - 2
     - Row ``k`` of ``R̂``, 24-bit parts, and above the R rows of a slot, row ``a`` of ``G``, entries ``b >= a``. Both sit in one wrapper, so that it is large enough for a register-file macro, and the fill and front never write or read the two halves in the same cycle (asserted).
   * - row
     - front
     - sort
     - 3
     - Corrected row ``k``, 24-bit parts.
   * - psi
     - front
     - select
     - 2
     - Row ``i`` of ``Ψ``, entries ``j >= i``, 32-bit parts.
   * - stage
     - sort
     - filter
     - 2
     - Filter row ``r``: ``τ'_k`` in LMMSE mode, ``ω^s`` otherwise.
   * - xi
     - sort
     - filter
     - 2
     - Feedback row ``ξ^s``, 32-bit parts.

Every step runs a fixed program of loop counters for its mode and layer count. The data chooses only the pivots of the post-sort and of each candidate, and the selected row, and each acts through a permutation register that remaps row addresses. A step's cycle count per job therefore depends on no data value. The select and sort steps share one reciprocal square root (``ilm_rsqrt``, round robin, one grant a cycle, ten cycles to the answer), so a step can wait a few cycles on the other, which depends on the mode of the neighbouring job but not on data. The filter overlaps the compute of one job with the weight-store words of the job before, and can hold up to three jobs (one in compute, one being written and the tail of one more in its output queue).

Each step has ``order_<step>_lanes`` complex multipliers (lanes) of its own, sized to its widest operands, and a few narrow real multipliers for scale factors. No lane is shared between steps. The fill, front, sort and filter build their products from one sliced multiplier (``ilm_order_mult``), and the select lane sums its pairs of products in one adder tree. Partial products are summed exactly, so the way a lane is built changes no result bit. With one lane, the fill forms each complex product from three real products, the sort takes two cycles for each complex product on two real products, and the filter's ``η`` borrows the gain multiplier of ``φ`` in the cycles that ``φ`` leaves it free.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 56

   * - Step
     - Lanes, reference
     - Lanes, implementation
     - Cycles per job (``L`` layers, ``P`` ports, ``B = ceil(L / lanes)``)
   * - fill
     - 8
     - 1
     - ``2L + 5 + P ceil(L (L + 1) / 2 / lanes)``: 181 at ``L = 8``, 93 at ``L = 4``.
   * - front
     - 8
     - 1
     - Decision feedback ``F(L) + B L (L + 1) / 2 + 7``, where ``F(L)``, the start of the correction, is set by the issue order of the triangular inverse (23, 33, 42, 51, 60, 70, 81 and 93 cycles for ``L = 1`` to 8 with 8 lanes, 23, 36, 50 and 67 with one lane). LMMSE adds the row norms and Chase with a list adds ``Ψ``. 136, 148 and 175 cycles at ``L = 8`` in decision-feedback, LMMSE and Chase mode, 114, 125 and 154 at ``L = 4``.
   * - select
     - 16
     - 1
     - Chase with a list: ``L + 25 + B' + (L - 2) (20 + B')`` with ``B' = ceil(L / 4)`` in the reference configuration, 167 at ``L = 8``; 126 at ``L = 4`` in the implementation configuration. Other jobs 2.
   * - sort
     - 8
     - 1
     - Detection modes: ``22 + L B + sum over s < L - 1 of (20 + (L - 1 - s) B + c_s)``, with ``c_s = 0`` for 8 lanes, 198 at ``L = 8``. With one lane, whose complex products take two cycles each, 23, 54, 97 and 168 cycles for ``L = 1`` to 4. LMMSE ``15 + 6L``.
   * - filter
     - 16
     - 1
     - ``33 ceil(L / 2) + 19`` in the reference configuration, 151 at ``L = 8``; ``max(8 L max(L, 2) + 17, output)`` in the implementation configuration, with an output of 61 cycles in LMMSE mode and 109 otherwise, 145 at ``L = 4``.

The interval between job starts is the longest of these for the jobs in the pipeline, plus any wait on the reciprocal square root. The bound that ``make test-order`` checks is 200 cycles for every mode and layer count, the specification's limit. The limit is the same at 16 layers. There the lane counts of each step and the number of reciprocal square roots (``order_rsqrt_units``, two at the wide configuration against one elsewhere) come from the configuration, because a Chase job at 16 layers needs about 272 reciprocal operations.

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Figure
     - Value
     - Measured by
   * - Job interval at ``L = 8``, reference configuration, back to back, worst over all modes and mixed sequences
     - 198 cycles, averages 182.2 (LMMSE) to 187.8 (Chase, list of 2) over the three seeds
     - ``make test-order``
   * - Job interval at ``L = 4``, implementation configuration, back to back, worst over all modes and mixed sequences
     - 168 cycles, set by the sort step, averages 125.9 (LMMSE) to 151.5 (Chase, list of 2) over the three seeds
     - ``make test-order``
   * - Worst per-layer SINR deviation of the stored filter up to 30 dB
     - -0.042 dB
     - ``make accuracy``

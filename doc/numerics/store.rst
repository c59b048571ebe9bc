Weight store layout
-------------------

Each bank holds one record of ``ws_stride`` 288-bit words per PRB group, at word ``g * ws_stride + i`` for group ``g``. A word holds eight 36-bit fields, field ``i`` at bits ``[36i+35:36i]``. A complex coefficient field has its real part in the low 18 bits and its imaginary part in the high 18 bits, both two's complement.

.. list-table::
   :header-rows: 1
   :widths: 24 26 50

   * - Region
     - Words
     - Content
   * - Filter
     - ``Lmax * P/8`` from 0
     - Word ``n * P/8 + b`` holds ``f`` of natural layer ``n`` for ports ``8b`` to ``8b+7``.
   * - Feedback
     - ``Lmax`` from ``Lmax * P/8``
     - Word ``s`` holds the feedback terms of detection stage ``s``.
   * - Record
     - 2
     - Word 0 holds ``ilm_layer_rec_t`` of natural layer ``n`` in field ``n``. Word 1 holds ``ilm_group_rec_t``.
   * - Precoder
     - ``Lmax * P/8 + 1``
     - Word ``l * P/8 + b`` holds ``w`` of layer ``l`` for ports ``8b`` to ``8b+7``. The last word holds ``ilm_dl_rec_t``.

An uplink job writes the filter, feedback and record regions of its group, and a downlink job writes the precoder region. A group that has both an uplink and a downlink allocation in one slot therefore keeps both sets of terms.

Read port
~~~~~~~~~

The active bank has one read port, which the combiner (``WsReadSfa``) and the list detector (``WsReadChase``) share. A reader asks for one region of one group and receives its words in order, one per cycle, starting two cycles after the grant. Regions are streamed back to back, and the next grant is given in the cycle the previous region issues its last word. Requests are granted round robin. A reader that asks for the record region of the same group as the granted record request joins that grant, so both readers receive the two record words of one read.

Each reader keeps the terms of two groups. When the first vector of a group reaches a reader, the reader asks for the next group's regions as soon as no vector or stage copy still reads its other entry, and at the start of a slot it asks for the slot's first group. No word is written into an entry that is still read. The combiner asks for its filter region and then its record region, and the list detector for its feedback region and then its record region. In a downlink slot the combiner reads only the precoder region.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Words per group
     - Reference configuration
     - Implementation configuration
   * - Combiner (filter and record)
     - 34
     - 6
   * - List detector (feedback and record)
     - 10
     - 6
   * - Port busy, record read shared
     - 42
     - 10

With one-PRB groups a group lasts 48 cycles (12 vectors of 4 cycles), so the port is busy 42 of every 48 cycles in the reference configuration. At line rate the list detector's feedback stream follows the combiner's filter stream, and the two record requests meet while it is read. Without the shared read the port would be busy 44 cycles per group, and a group's terms would arrive too late for its first vector.

Detection stages
~~~~~~~~~~~~~~~~

In decision-feedback and Chase modes the layers are detected one stage at a time. Stage 0 is detected first. In Chase mode it is the list layer, and in decision-feedback mode it is the layer that BLAST ordering detects first. ``perm[s]`` of the group record is the natural layer of stage ``s`` for ``s < L``, and ``list_layer`` is ``perm[0]``. In LMMSE mode ``perm`` carries the sorted QR order and is not used by the datapath.

The combiner output ``z_n`` of natural layer ``n`` (19-bit complex, 12 fraction bits) is the unbiased front-end output, in grid units of the layer's own constellation. For the layer at stage ``s``,

``z_perm[s] ≈ x_s + sum over t < s of b_st * x_t + noise``

where ``x_t`` is the grid point (odd integers) of stage ``t``. Feedback word ``s`` field ``t`` holds ``fb_st`` for ``t < s``, and zero for ``t >= s``, with

``b_st = fb_st * 2^(s_B - 16)``

and ``s_B`` the ``feedback_shift`` of the group record. A stage cancels the decisions of the earlier stages, ``u_s = z_perm[s] - sum over t < s of b_st * x̂_t``, and slices ``u_s`` on its own constellation. The unbiasing factor and each layer's grid scale are folded into ``f`` and ``fb``.

The stage metric, in LLR units (natural log), is

``m_s = w_s |u_s - x̂_s|^2 - v_s |u_s|^2``

where ``w_s`` is the LLR weight of the stage's natural layer in record word 0 and ``v_s = (1 - σ^2 / d_ss^2) / c_M`` is the stage's energy weight. Feedback word ``s`` holds ``v_s`` in its own field ``s``, which carries no feedback term: bits ``[36s+15:36s]`` are the mantissa ``v_m`` and bits ``[36s+21:36s+16]`` the shift ``v_sh``, with ``v_s = v_m * 2^-v_sh``, and the other bits of the field are zero. A dead stage has ``v_s = 0``.

In LMMSE mode the LLR weight is ``SINR / c_M`` of the unbiased LMMSE filter. In decision-feedback and Chase modes it is ``(d_kk^2 - σ^2) / (σ^2 c_M)`` of the layer's stage, the unbiased SINR of decision feedback divided by ``c_M``.

With these weights the sum of the stage metrics is the ML metric ``||y - Hx||^2 / σ^2`` up to a constant common to every candidate. In unit-energy terms, stage ``s`` of the extended model contributes ``d_ss^2 |v - b|^2 - σ^2 |b|^2``, where ``v = (1 - σ^2 / d_ss^2) u`` is the biased value, and this equals ``(d_ss^2 - σ^2) |u - b|^2 - σ^2 (1 - σ^2 / d_ss^2) |u|^2``. Divided by ``σ^2`` and taken to grid units it is ``m_s``. The second term depends on the earlier decisions through ``u_s``, so it must stay in a candidate's cost. Slicing and the fallback of a bit without a counter-hypothesis compare points of one stage at the same ``u_s``, so neither depends on it.

Downlink terms
~~~~~~~~~~~~~~

The precoded sample of port ``p`` is ``sum over layers l of W_pl * d_l``, where ``d_l`` is the 16-bit layer symbol of ``s_axis_dl`` and ``W_pl = w_pl * 2^(s_W - 17)``. ``s_W`` is the ``precoder_shift`` of the downlink record, which also carries the job's layer count. ``W`` already includes the layer amplitude and the power normalization ``beta``. ``DL_SCALE`` is applied by the combiner.

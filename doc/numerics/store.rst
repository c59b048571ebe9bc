Weight store layout
-------------------

The record of a PRB group is ``ws_stride`` 288-bit words, and the weight engine writes word ``i`` of group ``g`` by those two indices. How a bank stores the record is given under Read ports. A word holds eight 36-bit fields, field ``i`` at bits ``[36i+35:36i]``. A complex coefficient field has its real part in the low 18 bits and its imaginary part in the high 18 bits, both two's complement.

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

The downlink record ``ilm_dl_rec_t`` takes the whole 288-bit word:

.. list-table::
   :header-rows: 1
   :widths: 24 16 60

   * - Field
     - Bits
     - Content
   * - ``valid``
     - 0
     - 1 in every record written
   * - ``precoder_shift``
     - 8:1
     - ``s_W``, two's complement
   * - ``layers``
     - 12:9
     - ``L``
   * - ``rsvd``
     - 287:13
     - written as zero

An uplink job writes the filter, feedback and record regions of its group, and a downlink job writes the precoder region. A group that has both an uplink and a downlink allocation in one slot therefore keeps both sets of terms.

Read ports
~~~~~~~~~~

Each bank is built as two stores with a read port each, so the combiner and the list detector never wait for each other. The combiner store holds, per group, the filter words, then a copy of the group record (record word 1), then the precoder words, and only the combiner (``WsReadSfa``) reads it. The detector store holds, per group, the feedback words and then both record words, and only the list detector (``WsReadChase``) reads it. A write of record word 1 goes to both stores, and every other word goes to the one store that holds it.

A reader asks for one region of one group and receives its words in order, one per cycle, starting two cycles after the grant. A port grants a request at once when it is idle, or in the cycle its previous region issues its last word, so a request waits only for the region in progress on its own port.

.. list-table::
   :header-rows: 1
   :widths: 22 38 20 20

   * - Port
     - Region
     - Reference words
     - Implementation words
   * - Combiner
     - ``ILM_WS_FILTER``: filter, then the group record
     - 33
     - 5
   * - Combiner
     - ``ILM_WS_PRECODER``: precoder, then the downlink record
     - 33
     - 5
   * - List detector
     - ``ILM_WS_FEEDBACK``
     - 8
     - 4
   * - List detector
     - ``ILM_WS_RECORD``
     - 2
     - 2

The combiner asks for one region per group. The list detector asks for its feedback region and, as soon as that is granted, for its record region, so the two follow each other on its port without a gap. At most 33 of the 48 cycles of a one-PRB group (12 vectors of 4 cycles) are reads on the combiner port in the reference configuration, and 10 on the list-detector port, which leaves 15 and 38 cycles. In the implementation configuration the figures are 5 and 6. Per group the two stores take 66 and 10 words in the reference configuration and 10 and 6 in the implementation configuration.

Each reader keeps the terms of two groups. When the first vector of a group reaches a reader, the reader asks for the next group's terms as soon as no vector or stage copy still reads its other entry, and at the start of a slot it asks for the slot's first group. No word is written into an entry that is still read. In a downlink slot the combiner reads only the precoder region.

The first vector of a group can be admitted 48 cycles after the first vector of the group before it at the earliest, and both readers must hold its terms by then. The assertion ``ilm_io_admit_next_group_cached`` checks this in every top-level simulation from each admitted first vector whose next group differs from its own, at the earliest admission cycle, whatever the input timing. The watch counts from the admission of the group before, so input gaps and LLR backpressure do not relax it.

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

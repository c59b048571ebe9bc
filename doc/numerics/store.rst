Weight store layout
-------------------

The record of a PRB group is ``ws_stride`` words, and the weight engine writes word ``i`` of group ``g`` by those two indices. How a bank stores the record is given under Read ports. A field is 36 bits, and field ``i`` of a word sits at bits ``[36i+35:36i]``. A complex coefficient field has its real part in the low 18 bits and its imaginary part in the high 18 bits, both two's complement. Words of the filter and precoder regions hold ``N_w = ws_entries`` fields, and every other word holds eight fields in its low 288 bits. ``N_w`` is ``max(8, P Lmax / 32)``, so 8 at the reference and implementation configurations and 32 at the wide one.

The filter and precoder regions are layer-major. The coefficient of layer ``n`` and port ``p`` is entry ``e = n P + p`` of its region, in field ``e mod N_w`` of word ``floor(e / N_w)``. With ``N_w = 8`` this is word ``n P/8 + floor(p/8)``, field ``p mod 8``. A feedback row and the layer records take ``R = ws_row_words = ceil(Lmax / 8)`` words, one up to 8 layers and two at 16, and entry ``j`` of them is field ``j mod 8`` of their word ``floor(j / 8)``.

.. list-table::
   :header-rows: 1
   :widths: 24 26 50

   * - Region
     - Words
     - Content
   * - Filter
     - ``Lmax P / N_w`` from 0
     - ``f`` of every natural layer and port, layer-major.
   * - Feedback
     - ``Lmax R`` from ``Lmax P / N_w``
     - Row ``s`` (words ``s R`` to ``s R + R - 1`` of the region) holds the feedback terms of detection stage ``s``.
   * - Record
     - ``R + 1``
     - Words 0 to ``R - 1`` hold ``ilm_layer_rec_t`` of natural layer ``n`` in entry ``n``. Word ``R`` (``ws_group_record_word``) holds ``ilm_group_rec_t``.
   * - Precoder
     - ``Lmax P / N_w + 1``
     - ``w`` of every layer and port, layer-major. The last word (``ws_dl_record_word``) holds ``ilm_dl_rec_t`` in its low 288 bits.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Region words
     - 8 ports, 4 layers
     - 32 ports, 8 layers
     - 64 ports, 16 layers
   * - Filter
     - 4
     - 32
     - 32
   * - Feedback
     - 4
     - 8
     - 32
   * - Record
     - 2
     - 2
     - 3
   * - Precoder
     - 5
     - 33
     - 33

The downlink record ``ilm_dl_rec_t`` takes 288 bits. ``layers`` is ``layer_cnt_w`` bits wide, 4 up to 8 layers and 5 at 16 layers, and the table gives the fields up to 8 layers:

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

Each bank is built as two stores with a read port each, so the combiner and the list detector never wait for each other. The combiner store holds, per group, the filter words, then a copy of the group record (record word ``R``), then the precoder words, and only the combiner (``WsReadSfa``) reads it. Its words are ``36 N_w`` bits wide, which at the wide configuration are four 288-bit macros side by side. The detector store holds, per group, the feedback words and then every record word in 288-bit words, and only the list detector (``WsReadChase``) reads it. A write of the group record goes to both stores, and every other word goes to the one store that holds it.

A reader asks for one region of one group and receives its words in order, one per cycle, starting two cycles after the grant. A port grants a request at once when it is idle, or in the cycle its previous region issues its last word, so a request waits only for the region in progress on its own port.

.. list-table::
   :header-rows: 1
   :widths: 18 34 16 16 16

   * - Port
     - Region
     - Words, 32 x 8
     - Words, 8 x 4
     - Words, 64 x 16
   * - Combiner
     - ``ILM_WS_FILTER``: filter, then the group record
     - 33
     - 5
     - 33
   * - Combiner
     - ``ILM_WS_PRECODER``: precoder, then the downlink record
     - 33
     - 5
     - 33
   * - List detector
     - ``ILM_WS_FEEDBACK``
     - 8
     - 4
     - 32
   * - List detector
     - ``ILM_WS_RECORD``
     - 2
     - 2
     - 3

The combiner asks for one region per group. The list detector asks for its feedback region and, as soon as that is granted, for its record region, so the two follow each other on its port without a gap. At most 33 of the 48 cycles of a one-PRB group (12 vectors of 4 cycles) are reads on the combiner port in the reference configuration, and 10 on the list-detector port, which leaves 15 and 38 cycles. In the implementation configuration the figures are 5 and 6, and in the wide configuration 33 and 35, within the 36 cycles that a group may take on either port. Per group the two stores take 66 and 10 words in the reference configuration, 10 and 6 in the implementation configuration and 66 and 35 in the wide configuration.

Each reader keeps the terms of two groups. When the first vector of a group reaches a reader, the reader asks for the next group's terms as soon as no vector or stage copy still reads its other entry, and at the start of a slot it asks for the slot's first group. No word is written into an entry that is still read. In a downlink slot the combiner reads only the precoder region.

The first vector of a group can be admitted 48 cycles after the first vector of the group before it at the earliest, and both readers must hold its terms by then. The assertion ``ilm_io_admit_next_group_cached`` checks this in every top-level simulation from each admitted first vector whose next group differs from its own, at the earliest admission cycle, whatever the input timing. The watch counts from the admission of the group before, so input gaps and LLR backpressure do not relax it.

Detection stages
~~~~~~~~~~~~~~~~

In decision-feedback and Chase modes the layers are detected one stage at a time. Stage 0 is detected first. In Chase mode it is the list layer, and in decision-feedback mode it is the layer that BLAST ordering detects first. ``perm[s]`` of the group record is the natural layer of stage ``s`` for ``s < L``, and ``list_layer`` is ``perm[0]``. In LMMSE mode ``perm`` carries the sorted QR order and is not used by the datapath.

The combiner output ``z_n`` of natural layer ``n`` (19-bit complex, 12 fraction bits) is the unbiased front-end output, in grid units of the layer's own constellation. For the layer at stage ``s``,

``z_perm[s] ≈ x_s + sum over t < s of b_st * x_t + noise``

where ``x_t`` is the grid point (odd integers) of stage ``t``. Entry ``t`` of feedback row ``s`` holds ``fb_st`` for ``t < s``, and zero for ``t >= s``, with

``b_st = fb_st * 2^(s_B - 16)``

and ``s_B`` the ``feedback_shift`` of the group record. A stage cancels the decisions of the earlier stages, ``u_s = z_perm[s] - sum over t < s of b_st * x̂_t``, and slices ``u_s`` on its own constellation. The unbiasing factor and each layer's grid scale are folded into ``f`` and ``fb``.

The stage metric, in LLR units (natural log), is

``m_s = w_s |u_s - x̂_s|^2 - v_s |u_s|^2``

where ``w_s`` is the LLR weight of the stage's natural layer in its layer record and ``v_s = (1 - σ^2 / d_ss^2) / c_M`` is the stage's energy weight. Feedback row ``s`` holds ``v_s`` in its own entry ``s``, which carries no feedback term: bits 15:0 of the entry's field are the mantissa ``v_m`` and bits 21:16 the shift ``v_sh``, with ``v_s = v_m * 2^-v_sh``, and the other bits of the field are zero. A dead stage has ``v_s = 0``.

In LMMSE mode the LLR weight is ``SINR / c_M`` of the unbiased LMMSE filter. In decision-feedback and Chase modes it is ``(d_kk^2 - σ^2) / (σ^2 c_M)`` of the layer's stage, the unbiased SINR of decision feedback divided by ``c_M``.

With these weights the sum of the stage metrics is the ML metric ``||y - Hx||^2 / σ^2`` up to a constant common to every candidate. In unit-energy terms, stage ``s`` of the extended model contributes ``d_ss^2 |v - b|^2 - σ^2 |b|^2``, where ``v = (1 - σ^2 / d_ss^2) u`` is the biased value, and this equals ``(d_ss^2 - σ^2) |u - b|^2 - σ^2 (1 - σ^2 / d_ss^2) |u|^2``. Divided by ``σ^2`` and taken to grid units it is ``m_s``. The second term depends on the earlier decisions through ``u_s``, so it must stay in a candidate's cost. Slicing and the fallback of a bit without a counter-hypothesis compare points of one stage at the same ``u_s``, so neither depends on it.

Downlink terms
~~~~~~~~~~~~~~

The precoded sample of port ``p`` is ``sum over layers l of W_pl * d_l``, where ``d_l`` is the 16-bit layer symbol of ``s_axis_dl`` and ``W_pl = w_pl * 2^(s_W - 17)``. ``s_W`` is the ``precoder_shift`` of the downlink record, which also carries the job's layer count. ``W`` already includes the layer amplitude and the power normalization ``beta``. ``DL_SCALE`` is applied by the combiner.

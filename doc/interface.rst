Illimani-MIMO interface specification
=====================================

Illimani-MIMO has one clock, ``clk``, and one active-low asynchronous reset, ``rst_n``. Every other port is synchronous to ``clk``. The block takes channel estimates and received samples on AXI4-Stream slave ports, returns soft bits and precoded samples on AXI4-Stream master ports, and is programmed over APB4. Figures are given for the reference configuration (32 ports, 8 layers, 273 PRBs, 16 UEs), the implementation configuration (8 ports, 4 layers, 24 PRBs, 16 UEs) and the wide configuration (64 ports, 16 layers, 273 PRBs, 16 UEs). ``P`` is the port count, ``Lmax`` the layer count and ``N`` the PRB count of the configuration. ``B``, ``D`` and ``K`` are the widths of a beat in ports, layers and LLRs, given in Port widths.

Every uplink allocation is detected in the mode its descriptor names (LMMSE, BLAST-ordered MMSE decision feedback or Chase list), and every downlink allocation is precoded from its own estimates.

Ports
-----

The In reset column gives what an output shows, and what becomes of an input, while the block is in reset (see Reset).

.. list-table::
   :header-rows: 1
   :widths: 20 6 7 7 12 48

   * - Port
     - Dir
     - Width
     - Clock
     - In reset
     - Content
   * - ``clk``
     - in
     - 1
     - 
     - 
     - 368.64 MHz clock of the whole block, APB included.
   * - ``rst_n``
     - in
     - 1
     - none
     - 
     - Asynchronous active-low reset of the whole block, released synchronously inside it.
   * - ``s_axis_ce_tvalid``
     - in
     - 1
     - ``clk``
     - ignored
     - Estimate beat valid.
   * - ``s_axis_ce_tready``
     - out
     - 1
     - ``clk``
     - low
     - Estimate beat taken.
   * - ``s_axis_ce_tdata``
     - in
     - ``32B``
     - ``clk``
     - ignored
     - ``B`` complex estimates (Sample packing).
   * - ``s_axis_ce_tuser``
     - in
     - 24
     - ``clk``
     - ignored
     - Block header, read on the first beat of a block (Channel-estimate blocks).
   * - ``s_axis_ce_tlast``
     - in
     - 1
     - ``clk``
     - ignored
     - Last beat of a block.
   * - ``s_axis_rx_tvalid``
     - in
     - 1
     - ``clk``
     - ignored
     - Uplink sample beat valid.
   * - ``s_axis_rx_tready``
     - out
     - 1
     - ``clk``
     - low
     - Uplink sample beat taken.
   * - ``s_axis_rx_tdata``
     - in
     - ``32B``
     - ``clk``
     - ignored
     - ``B`` complex received samples (Sample packing).
   * - ``s_axis_rx_tuser``
     - in
     - 8
     - ``clk``
     - ignored
     - Symbol header, read on the first beat of a symbol (Data stream framing).
   * - ``s_axis_rx_tlast``
     - in
     - 1
     - ``clk``
     - ignored
     - Last beat of a symbol.
   * - ``s_axis_dl_tvalid``
     - in
     - 1
     - ``clk``
     - ignored
     - Downlink layer beat valid.
   * - ``s_axis_dl_tready``
     - out
     - 1
     - ``clk``
     - low
     - Downlink layer beat taken.
   * - ``s_axis_dl_tdata``
     - in
     - ``32D``
     - ``clk``
     - ignored
     - Layer symbols of one subcarrier (Sample packing).
   * - ``s_axis_dl_tuser``
     - in
     - 8
     - ``clk``
     - ignored
     - Symbol header, read on the first beat of a symbol (Data stream framing).
   * - ``s_axis_dl_tlast``
     - in
     - 1
     - ``clk``
     - ignored
     - Last beat of a symbol.
   * - ``m_axis_llr_tvalid``
     - out
     - 1
     - ``clk``
     - low
     - LLR beat valid.
   * - ``m_axis_llr_tready``
     - in
     - 1
     - ``clk``
     - ignored
     - LLR beat taken by the decoder.
   * - ``m_axis_llr_tdata``
     - out
     - ``8K``
     - ``clk``
     - not valid
     - ``K`` LLRs (LLR stream).
   * - ``m_axis_llr_tkeep``
     - out
     - ``K``
     - ``clk``
     - not valid
     - One bit per LLR of the beat that is valid.
   * - ``m_axis_llr_tdest``
     - out
     - 4
     - ``clk``
     - not valid
     - UE index.
   * - ``m_axis_llr_tuser``
     - out
     - 8
     - ``clk``
     - not valid
     - Slot tag.
   * - ``m_axis_llr_tlast``
     - out
     - 1
     - ``clk``
     - not valid
     - Last beat of a UE in the slot.
   * - ``m_axis_tx_tvalid``
     - out
     - 1
     - ``clk``
     - low
     - Precoded sample beat valid.
   * - ``m_axis_tx_tready``
     - in
     - 1
     - ``clk``
     - ignored
     - Precoded sample beat taken by the radio.
   * - ``m_axis_tx_tdata``
     - out
     - ``32B``
     - ``clk``
     - not valid
     - ``B`` complex port samples (Sample packing).
   * - ``m_axis_tx_tuser``
     - out
     - 8
     - ``clk``
     - not valid
     - Symbol header, valid on every beat (Data stream framing).
   * - ``m_axis_tx_tlast``
     - out
     - 1
     - ``clk``
     - not valid
     - Last beat of a symbol.
   * - ``psel``
     - in
     - 1
     - ``clk``
     - ignored
     - APB select.
   * - ``penable``
     - in
     - 1
     - ``clk``
     - ignored
     - APB access phase.
   * - ``pwrite``
     - in
     - 1
     - ``clk``
     - ignored
     - APB write, low for a read.
   * - ``paddr``
     - in
     - 12
     - ``clk``
     - ignored
     - APB byte address (Registers).
   * - ``pwdata``
     - in
     - 32
     - ``clk``
     - ignored
     - APB write data.
   * - ``pstrb``
     - in
     - 4
     - ``clk``
     - ignored
     - APB write strobes. Only ``4'b1111`` is accepted on a write.
   * - ``pprot``
     - in
     - 3
     - ``clk``
     - ignored
     - APB protection type, ignored at all times.
   * - ``prdata``
     - out
     - 32
     - ``clk``
     - not valid
     - APB read data, valid with ``pready`` in the access phase of a read.
   * - ``pready``
     - out
     - 1
     - ``clk``
     - low
     - APB ready. Low only to hold a COMMIT (see COMMIT) and in reset.
   * - ``pslverr``
     - out
     - 1
     - ``clk``
     - low
     - APB error, valid with ``pready``.
   * - ``irq``
     - out
     - 1
     - ``clk``
     - low
     - Level interrupt, high while ``IRQ_STATUS & IRQ_ENABLE`` is nonzero.

Every stream follows AXI4-Stream: a beat transfers in a cycle where ``tvalid`` and ``tready`` are both high, a source holds ``tvalid`` and its payload until the transfer, and ``tready`` may change at any time.

Port widths
~~~~~~~~~~~

The data and LLR streams are as wide as the configuration needs, and every other port has the width given above at every configuration. A beat of ``s_axis_ce``, ``s_axis_rx`` or ``m_axis_tx`` carries ``B = max(8, P/4)`` ports, so a 32-port or 64-port vector is 4 beats and an 8-port vector is one. A beat of ``s_axis_dl`` carries one vector of ``D = max(8, Lmax)`` layers. A beat of ``m_axis_llr`` carries ``K = max(16, 2 Lmax)`` LLRs, and one vector yields at most ``8 Lmax`` LLRs.

.. list-table::
   :header-rows: 1
   :widths: 46 18 12 12 12

   * - Quantity
     - Rule
     - Reference
     - Implementation
     - Wide
   * - Ports per beat, ``B``
     - ``max(8, P/4)``
     - 8
     - 8
     - 16
   * - ``s_axis_ce_tdata``, ``s_axis_rx_tdata``, ``m_axis_tx_tdata``
     - ``32B`` bits
     - 256
     - 256
     - 512
   * - Beats per vector on ``s_axis_rx`` and ``m_axis_tx``
     - ``P/B``
     - 4
     - 1
     - 4
   * - Layers per beat of ``s_axis_dl``, ``D``
     - ``max(8, Lmax)``
     - 8
     - 8
     - 16
   * - ``s_axis_dl_tdata``
     - ``32D`` bits
     - 256
     - 256
     - 512
   * - LLRs per beat, ``K``
     - ``max(16, 2 Lmax)``
     - 16
     - 16
     - 32
   * - ``m_axis_llr_tdata``
     - ``8K`` bits
     - 128
     - 128
     - 256
   * - ``m_axis_llr_tkeep``
     - ``K`` bits
     - 16
     - 16
     - 32
   * - LLRs of one vector, at most
     - ``8 Lmax``
     - 64
     - 32
     - 128
   * - Estimate block of a PRB with ``Lmax`` layers
     - ``Lmax * P/B`` beats
     - 32
     - 4
     - 64
   * - TX beats per symbol
     - ``12N * P/B``
     - 13,104
     - 288
     - 13,104

Sample packing
~~~~~~~~~~~~~~

A beat of ``s_axis_ce``, ``s_axis_rx`` or ``m_axis_tx`` holds ``B`` complex values, and a beat of ``s_axis_dl`` holds ``D``. Value ``i`` occupies bits ``[32i+31:32i]``, with the in-phase part in ``[32i+15:32i]`` and the quadrature part in ``[32i+31:32i+16]``, both two's complement. On ``s_axis_rx`` and ``m_axis_tx`` value ``i`` of beat ``b`` of a vector is port ``Bb+i``, and a vector is ``P/B`` beats. On ``s_axis_dl`` a vector is one beat, and value ``i`` is the symbol of layer ``i`` of the downlink allocation group that owns the subcarrier's PRB, in the group's layer order (UE index, then the UE's own layer index). Values at or above the group's layer count are ignored, and so is every value of a subcarrier whose PRB has no downlink allocation. A symbol is ``12N`` vectors in ascending subcarrier order on every data port.

Data stream framing
~~~~~~~~~~~~~~~~~~~

``s_axis_rx`` and ``s_axis_dl`` carry one symbol per packet. ``tlast`` marks the last beat of a symbol. ``tuser`` is read on the first beat of a symbol:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - ``[3:0]``
     - ``symbol``
     - Symbol index in the slot, 0 to 13.
   * - ``[4]``
     - ``sos``
     - Start of slot. Set on the first beat of the first symbol a source sends for a slot.
   * - ``[7:5]``
     - 
     - Reserved. A source drives zero, and the block ignores them.

A beat with ``sos`` set is always taken as the first beat of a new symbol, so a source must drive ``tuser[4]`` low on every other beat. The first beat after a ``tlast`` beat is also the first beat of a symbol. The block ignores ``tuser`` on other beats.

``m_axis_tx`` is framed in the same way, one downlink symbol per packet, and its ``tuser`` is valid on every beat. ``symbol`` is the index of the symbol in the map, and ``sos`` is set on the first beat of the first downlink symbol of each slot and nowhere else.

Channel-estimate blocks
~~~~~~~~~~~~~~~~~~~~~~~

Each estimate block carries the estimates of one PRB for one slot and one direction. The block is ``L`` layer columns of ``P/B`` beats, column by column, where ``L`` is the layer count of the allocation group that owns the PRB. Value ``i`` of beat ``b`` of column ``c`` is the estimate of port ``Bb+i`` for column ``c``. Columns follow the allocation group's layer order (UE index, then the UE's own layer index). ``tlast`` marks the last beat. ``tuser`` is read on the first beat of a block:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - ``[8:0]``
     - ``prb``
     - PRB index, 0 to ``N-1``.
   * - ``[9]``
     - ``dir``
     - 0 uplink (DMRS), 1 downlink (SRS).
   * - ``[15:10]``
     - ``exponent``
     - Signed block exponent ``e``. A mantissa ``m`` stands for ``m * 2^e`` (see the numerics specification).
   * - ``[23:16]``
     - ``tag``
     - Slot tag of the slot the estimates belong to, as returned by ``LAST_TAG`` after its commit.

LLR stream
~~~~~~~~~~

``m_axis_llr`` carries ``K`` signed 8-bit LLRs per beat. LLR ``j`` occupies ``tdata[8j+7:8j]`` and is valid where ``tkeep[j]`` is set. Every beat is full except a UE's last beat of a slot, which may be partial. A partial beat keeps its LLRs in the low bytes, so ``tkeep`` is a run of ones from bit 0. ``tdest`` is the UE index, ``tuser`` the slot tag, and ``tlast`` is set on each UE's last beat of the slot and nowhere else.

A positive LLR favours bit value 0. The bits of a UE leave in this order: symbols in slot order, subcarriers ascending within a symbol, the UE's layers in its own layer order at each subcarrier, and each QAM symbol's bits ``b(0)`` to ``b(Qm-1)`` in the order of TS 38.211 Section 5.1. Beats of one UE leave in order. Beats of different UEs interleave in an order that is not specified.

TX stream
~~~~~~~~~

Every downlink symbol of the active slot's map leaves ``m_axis_tx`` as one packet of exactly ``12N * P/B`` beats, in map order, whether it was received, padded or zero-filled. ``tlast`` is set on the last beat of each symbol and nowhere else. Samples of a subcarrier whose PRB has no downlink allocation are zero. The samples of an allocated subcarrier are defined in the numerics specification (Downlink combining). A symbol that ``s_axis_dl`` discards produces no beat.

Reset
-----

The block has one reset, ``rst_n``, for its one clock domain. No port, unit or direction has a reset of its own, so a reset always applies to the whole block. ``rst_n`` takes effect asynchronously and is released through a two-stage synchronizer inside the block.

Reset clears every register in the register map to its reset value, frees all three descriptor pages with their descriptors and slot settings, and empties every FIFO and pipeline. Everything in flight is dropped: estimate beats and jobs in the weight engine, vectors in the datapath, and LLR and TX beats not yet sent. Both weight banks count as empty, because no page is PENDING or ACTIVE after reset and a bank is read only after the jobs of a slot committed after the reset have written it. RAM contents are not cleared and are never read before they are written.

While ``rst_n`` is low, and in the two cycles after it rises (the quiet cycles, which end at the first and second rising edges of ``clk`` after ``rst_n`` rises), ``s_axis_ce_tready``, ``s_axis_rx_tready``, ``s_axis_dl_tready`` and ``pready`` are low, so no port accepts a transfer while the logic behind it is in reset. ``m_axis_llr_tvalid``, ``m_axis_tx_tvalid`` and ``irq`` are low in the same cycles. Each port then behaves as follows:

.. list-table::
   :header-rows: 1
   :widths: 18 32 50

   * - Port
     - In reset
     - After reset
   * - ``s_axis_ce``
     - ``tready`` low.
     - ``tready`` stays low until a committed slot is PENDING (see Channel estimates).
   * - ``s_axis_rx``, ``s_axis_dl``
     - ``tready`` low. An offered beat stays with its source.
     - ``tready`` is registered and can first be high in the second cycle after the quiet cycles. The port discards beats with FRAMING (NO_SOS or DL_NO_SOS) until a beat with ``sos`` set, which it holds for the first slot (see Data ports between slots).
   * - ``m_axis_llr``, ``m_axis_tx``
     - ``tvalid`` falls as soon as ``rst_n`` is low. A beat that was offered and not taken is lost, and a packet cut this way never gets its ``tlast``, so the receiver must drop it.
     - ``tvalid`` stays low until the first slot after the reset has output.
   * - APB
     - ``pready`` and ``pslverr`` low.
     - Every access is served from the first cycle after the quiet cycles. An access whose access phase falls in that cycle completes there with ``pready`` high, even when its setup phase fell in the last quiet cycle.
   * - ``irq``
     - Low.
     - Low until an enabled interrupt is raised.

The requester must abandon an APB access that is in progress when ``rst_n`` falls. An access it still holds after the quiet cycles is served as a new access against the reset state, so a held COMMIT commits the empty page 0 with tag 0.

An upstream source or a downstream sink is not reset with the block. A source or sink that is reset on its own is seen by the block as a stream that stops or restarts in the middle of a packet. The beats that follow a cut packet are taken as its rest, up to the length or ``tlast`` that ends it, unless a beat with ``sos`` set or the idle timeout closes a cut symbol first (see Uplink symbols and Downlink symbols).

Estimate blocks across a reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A commit gives its page the tag held in ``NEXT_TAG``, which reset sets to 0. An estimator that is not reset with the block can still hold blocks of slots committed before the reset. The block does not know which blocks these are, and takes every block by its tag against the walk of the pending slot (see Channel estimates). To keep the earlier blocks out, software must write ``NEXT_TAG`` after a reset and before the first commit with the tag that follows the last tag it gave the estimator before the reset. The tags then continue across the reset as if it had not happened. A write of ``NEXT_TAG`` in the first cycle after reset is served like any other access, so the first commit gets the written tag. A read of ``NEXT_TAG`` in that cycle returns 0.

With ``p`` the tag of the pending slot and ``t`` the tag of a block from before the reset, the outcome is:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - ``(t - p) mod 256``
     - Outcome
   * - 128 to 255
     - The block is discarded up to its ``tlast`` with FRAMING (STALE).
   * - 0
     - The block is taken as estimates of the pending slot.
   * - 1 to 127
     - The walk of the pending slot ends with FRAMING (MISSING), and the block waits for a slot with its tag.

When ``NEXT_TAG`` is written as above, the blocks of slots committed before the reset arrive ahead of those of the new slots, and each is older than the pending slot by 1 to 128, so it is discarded with STALE. When ``NEXT_TAG`` is left at 0, the first slot after the reset has tag 0 and the table applies as it stands: a block of an earlier slot with a tag from 1 to 127 ends the walk of slot 0, which then runs on zero estimates, and the block is later taken as the estimates of the slot that gets its tag.

A block cut by the reset is continued by the estimator up to its ``tlast``. Those beats are taken as one block whose header is the ``tuser`` of the first beat taken after the reset. An estimator that holds ``tuser`` through every beat of a block therefore has the rest of a cut block handled by its own tag, like the other blocks of its slot.

Start-up after reset
~~~~~~~~~~~~~~~~~~~~

After a reset software takes these steps:

#. Read ``ID`` and ``CONFIG``, and check the version and the configuration. An access started during the reset completes once the quiet cycles have passed.
#. Write ``NEXT_TAG`` with the tag that follows the last one given to the estimator before the reset, as described above. This must come before the first COMMIT. It can be left out after a power-on reset, or when the estimator was reset too.
#. Write ``IRQ_ENABLE``, and ``DEADLINE`` and ``IDLE_TIMEOUT`` where their reset values do not suit.
#. Program the write page, which is page 0, and write ``CTRL.COMMIT``. ``LAST_TAG`` then holds the slot's tag.
#. Give that tag to the estimator for the slot's estimate blocks, and start each data source at a beat with ``sos`` set.

``IRQ_STATUS`` and the counters need no clearing, since reset leaves them at zero.

Slot model
----------

Software describes a slot in a descriptor page and commits it. The block then computes the slot's weights from its channel estimates, and afterwards applies them to the slot's symbols. Slots are processed strictly in commit order.

Pages
~~~~~

There are three pages. Each is in one of four states, read from ``STATUS``:

.. list-table::
   :header-rows: 1

   * - Code
     - State
     - Meaning
   * - 0
     - FREE
     - Not committed. One free page is the write page.
   * - 1
     - QUEUED
     - Committed, waiting behind the pending slot.
   * - 2
     - PENDING
     - The weight engine's slot. Its jobs write the bank that the datapath does not read.
   * - 3
     - ACTIVE
     - The datapath's slot.

After reset every page is FREE and page 0 is the write page. Every access to the page registers (``0x080`` to ``0x17C``) goes to the write page. When a write page is committed, the lowest-numbered other free page becomes the write page. When every page is committed there is no write page: writes to page registers return ``PSLVERR`` and change nothing, reads of them return zero without error, and COMMIT is refused with OVERFLOW and changes nothing. A page that is freed starts with every descriptor invalid and its slot configuration at reset values.

COMMIT
~~~~~~

Writing 1 to ``CTRL.COMMIT`` commits the write page. The write is held with ``pready`` low until the commit is decided, at most 64 cycles. The outcome is visible from the cycle after the transfer completes:

* No write page: OVERFLOW is raised and nothing changes.
* A symbol map with a reserved code, an uplink symbol before a downlink symbol, or a reserved ``GROUP_SIZE`` code: MALFORMED is raised, ``MAL_INFO`` records reason SYMMAP or GROUP with index 0 and no dropped descriptor, and the page stays the write page with its contents.
* Otherwise the commit succeeds. The page gets the tag in ``NEXT_TAG`` as its slot tag, ``LAST_TAG`` shows that tag, ``NEXT_TAG`` increments modulo 256, and the page becomes PENDING if no page is PENDING, or QUEUED otherwise. Malformed descriptors are dropped during the commit as described below, each raising MALFORMED.

Descriptors
~~~~~~~~~~~

Descriptor ``n`` (0 to 15) describes UE ``n``. Its words are at ``0x100 + 8n`` (``DESC_LO``) and ``0x104 + 8n`` (``DESC_HI``).

.. list-table:: ``DESC_LO``
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - ``[8:0]``
     - ``prb_start``
     - First PRB.
   * - ``[17:9]``
     - ``prb_count``
     - Number of PRBs, at least 1.
   * - ``[21:18]``
     - ``layers``
     - Layer count, 1 to ``min(8, Lmax)``.
   * - ``[23:22]``
     - ``mode``
     - 0 LMMSE, 1 decision feedback, 2 Chase list; 3 is reserved.
   * - ``[27:24]``
     - ``list_size``
     - 1 to 8.
   * - ``[28]``
     - ``dir``
     - 0 uplink, 1 downlink.
   * - ``[30:29]``
     - 
     - Zero.
   * - ``[31]``
     - ``valid``
     - The descriptor takes part in the slot.

``DESC_HI[4k+3:4k]`` is the code of the UE's layer ``k``. For uplink it is the modulation: 1 QPSK, 2 16QAM, 3 64QAM, 4 256QAM. For downlink it is the layer amplitude code ``a``, amplitude ``(16-a)/16``, and every code from 0 to 15 is legal. Codes of layers at or above ``layers`` are ignored.

A downlink descriptor has no detection mode, and its ``mode`` and ``list_size`` must both be 0. An uplink descriptor always has a list size of at least 1, so an uplink descriptor written with ``dir`` set by mistake is dropped rather than precoded. A UE has one descriptor per slot, so it is either uplink or downlink in that slot.

At commit the valid descriptors are checked in index order. A descriptor is dropped with MALFORMED for the first of reasons 1 to 9 below that applies. Reasons 14 and 15 refuse the whole commit (see COMMIT).

.. list-table::
   :header-rows: 1

   * - Code
     - Reason
     - Rule
   * - 1
     - LAYERS
     - ``layers`` is 0, above 8, or above ``Lmax``.
   * - 2
     - MOD
     - Uplink, and a layer below ``layers`` has a code other than 1 to 4.
   * - 3
     - MODE
     - Uplink and ``mode`` is 3, or downlink and ``mode`` is not 0.
   * - 4
     - LIST
     - Uplink and ``list_size`` is 0 or above 8, or downlink and ``list_size`` is not 0.
   * - 5
     - RANGE
     - ``prb_count`` is 0 or ``prb_start + prb_count`` exceeds ``N``.
   * - 6
     - ALIGN
     - ``prb_start`` is not a multiple of the group size ``G``, or ``prb_count`` is not a multiple of ``G`` and the range does not end at PRB ``N-1``.
   * - 7
     - OVERLAP
     - The range overlaps, without being identical to, the range of an earlier surviving descriptor of the same direction.
   * - 8
     - COSCHED
     - The range is identical to that of an earlier surviving descriptor of the same direction, and mode or list size differ from it. This never applies to downlink.
   * - 9
     - LAYER_SUM
     - The range is identical to that of earlier surviving descriptors of the same direction, and the layers of those descriptors and this one would total more than ``Lmax``.
   * - 14
     - SYMMAP
     - ``SYMBOL_MAP`` holds code 3, or an uplink symbol comes before a downlink symbol.
   * - 15
     - GROUP
     - ``GROUP_SIZE`` is 3, and the symbol map is legal.

A UE has 1 to 8 layers at every configuration, and the descriptor format is the same at every configuration. The layer count of a group is bounded by ``Lmax`` through LAYERS for a UE alone and LAYER_SUM for co-scheduled UEs, so no job ever has more layers than the configuration. In the implementation configuration a UE of 5 or 6 layers is dropped with LAYERS, and in the wide configuration a group of two 8-layer UEs is full, so a third UE on the same range is dropped with LAYER_SUM.

Codes 10 to 13 are reserved and never recorded. Ranges of different directions never conflict, so an uplink and a downlink descriptor may cover the same PRBs.

``MAL_INFO`` records the index and reason of the lowest-numbered descriptor dropped by the commit and a mask of every dropped descriptor. The surviving descriptors of one direction with identical ranges form one allocation group and are detected or precoded jointly. Its layers are ordered by UE index, then by each UE's own layer index. This is the column order of the channel matrix and of the estimate blocks.

Groups and jobs
~~~~~~~~~~~~~~~

``GROUP_SIZE`` sets the PRB group size ``G`` (1, 2 or 4). Group ``g`` covers PRBs ``gG`` to ``gG+G-1``, and the last group of the carrier is short where ``N`` is not a multiple of ``G``. One set of weights is computed per allocated group, from the average of the estimates of its PRBs. Each allocated group of each direction is one job, so a slot has at most ``2 * ceil(N/G)`` jobs. A slot's jobs are its downlink groups in ascending order, then its uplink groups in ascending order. Downlink UEs yield no LLRs and never appear on ``m_axis_llr``.

Channel estimates
~~~~~~~~~~~~~~~~~

``s_axis_ce_tready`` is high only while a slot is PENDING and has jobs whose estimates are not all loaded, or while the rest of a block is discarded up to its ``tlast``. Such a discard is finished even when it outlasts the walk, or the slot leaves PENDING meanwhile. The block walks the pending slot's PRBs in job order (downlink, then uplink, each PRB ascending), and each block is taken against that walk:

* A block whose tag is the pending slot's tag and whose direction and PRB are the next expected ones is loaded.
* A block whose tag is the pending slot's and whose position is later in the walk is taken after every PRB skipped over is loaded as zero estimates with FRAMING (MISSING). If the block's PRB is not allocated in that direction, it is then discarded with FRAMING (UNMATCHED).
* A block whose tag is the pending slot's and whose position is earlier in the walk, or not allocated, is discarded with FRAMING (UNMATCHED).
* A block whose tag is older than the pending slot's (tag minus pending tag, modulo 256, is 128 or more) is discarded with FRAMING (STALE).
* A block whose tag is newer than the pending slot's (tag minus pending tag, modulo 256, from 1 to 127) ends the walk: every PRB not yet loaded is loaded as zero estimates with FRAMING (MISSING). The block is not taken, and waits until a slot with its tag is pending.
* A block that is shorter or longer than ``L * P/B`` beats raises FRAMING (LENGTH) and is padded with zeros or truncated at ``tlast``.

A group whose PRBs are all zero estimates yields zero weights, so its LLRs are zero.

A slot's jobs are late if they have not all retired ``DEADLINE`` cycles after the slot's first accepted estimate beat. That is the first beat with the slot's tag that ``s_axis_ce`` takes, whether it is loaded or discarded as UNMATCHED, and a slot that never gets such a beat is not timed. LATE_JOB is then raised once for the slot and ``LATE_TAG`` records its tag. Nothing is dropped. A job that retires in the cycle the count reaches ``DEADLINE`` is on time.

Bank swap
~~~~~~~~~

The banks swap, the PENDING page becomes ACTIVE, the old ACTIVE page is freed and the oldest QUEUED page becomes PENDING, in the first cycle in which all of these hold:

* a page is PENDING and all of its jobs, downlink and uplink, have retired;
* no page is ACTIVE, or the active slot is finished in both directions: every downlink symbol of its map has been taken or zero-filled and its last vector has reached the TX output FIFO, and every uplink symbol of its map has been taken or zero-filled, its last vector has reached the LLR output FIFO and every UE's last LLR beat has been written to that FIFO. A direction with no symbol in the map is finished from the start.

The swap does not wait for either output FIFO to empty. A commit that completes in the cycle of a swap sees the page states after the swap.

A slot whose map holds both directions (downlink symbols first) becomes ACTIVE only when all of its jobs have retired, so its downlink symbols wait for its uplink weights. The datapath takes its downlink symbols first, lets the shared multiply array drain, and then takes its uplink symbols. A special slot is therefore normally committed as two slots, its downlink part first, so that the downlink part is precoded before the uplink estimates arrive.

Uplink symbols
~~~~~~~~~~~~~~

The active slot expects its uplink symbols in symbol-map order. After reset, and after each swap, ``s_axis_rx`` discards beats with FRAMING (NO_SOS) until a beat with ``sos`` set. The slot has then started, and each symbol is handled by its index:

* The expected index: the symbol is processed.
* A later uplink index of the map: each skipped symbol is zero-filled (FRAMING, INDEX), then the symbol is processed in its own place.
* An earlier index, or an index that is not an uplink symbol of the map: the symbol is discarded up to its ``tlast`` with FRAMING (INDEX).
* A symbol with ``sos`` set after the slot has started: the slot is closed (FRAMING, EARLY_SOS). Every symbol not yet taken is zero-filled, and the beat is held until the next slot takes it as its first beat.

A symbol whose ``tlast`` comes early is padded with erased vectors to its full length (FRAMING, SHORT). A vector cut by ``tlast`` is erased. A symbol with no ``tlast`` at its last beat is truncated: the extra beats up to ``tlast`` are discarded (FRAMING, LONG). If ``IDLE_TIMEOUT`` is nonzero and the active slot still expects an uplink symbol, ``s_axis_rx_tready`` is high and no beat arrives for ``IDLE_TIMEOUT`` consecutive cycles, the slot is closed as for an early start of slot (FRAMING, TIMEOUT).

Zero-filled symbols and erased vectors yield LLRs of value 0 for every allocated resource element, so every UE's LLR count and ``tlast`` position stay as committed. Vectors of PRBs that are not allocated in uplink produce no LLRs.

Downlink symbols
~~~~~~~~~~~~~~~~

The active slot expects its downlink symbols on ``s_axis_dl`` in symbol-map order, one beat per vector. After reset, and after each swap, ``s_axis_dl`` discards beats with FRAMING (DL_NO_SOS) until a beat with ``sos`` set. The slot has then started, and each symbol is handled by its index:

* The expected index: the symbol is processed, and each vector leaves ``m_axis_tx`` as ``P/B`` beats.
* A later downlink index of the map: each skipped symbol is zero-filled (FRAMING, DL_INDEX), then the symbol is processed in its own place.
* An earlier index, or an index that is not a downlink symbol of the map: the symbol is discarded up to its ``tlast`` with FRAMING (DL_INDEX).
* A symbol with ``sos`` set after the slot has started: the slot's downlink part is closed (FRAMING, DL_EARLY_SOS). Every downlink symbol not yet taken is zero-filled, and the beat is held until the next slot takes it as its first beat.

A symbol whose ``tlast`` comes early is padded with zero vectors to its full length (FRAMING, DL_LENGTH). A symbol with no ``tlast`` at its last beat is truncated: the extra beats up to ``tlast`` are discarded (FRAMING, DL_LENGTH). If ``IDLE_TIMEOUT`` is nonzero and the active slot still expects a downlink symbol, ``s_axis_dl_tready`` is high and no beat arrives for ``IDLE_TIMEOUT`` consecutive cycles, the downlink part is closed as for an early start of slot (FRAMING, DL_TIMEOUT).

Zero-filled symbols and padding vectors leave as zero samples on every port and count nothing in ``TX_CLIP``.

Data ports between slots
~~~~~~~~~~~~~~~~~~~~~~~~

No slot is active from reset to the first swap. Outside the symbols of the active slot, each data port behaves as follows:

.. list-table::
   :header-rows: 1
   :widths: 40 14 46

   * - Condition
     - ``tready``
     - Beats
   * - No slot is active, and no beat is held
     - High
     - A beat without ``sos`` is discarded with FRAMING (NO_SOS or DL_NO_SOS). A beat with ``sos`` is taken and held.
   * - A beat with ``sos`` is held
     - Low
     - The held beat is taken as the first beat of the next slot that has symbols of the port's direction (on ``s_axis_rx`` of a mixed slot, once the downlink part is finished).
   * - Every symbol of the port's direction in the active slot has been taken or zero-filled, or the map holds none
     - Low
     - None until the next swap.

Mixed slots
~~~~~~~~~~~

In a slot whose map holds both directions, ``s_axis_rx_tready`` stays low until the downlink part is finished (see Bank swap), so the shared multiply array holds no downlink vector when the first uplink vector enters it. The uplink part then runs by the rules of Uplink symbols, and its NO_SOS discards and idle count start only at that point. Backpressure on ``m_axis_tx`` can therefore delay the uplink part of a mixed slot, but never stalls a vector inside the datapath.

Throughput
~~~~~~~~~~

The datapath takes one vector every 4 cycles in either direction, and a vector never stalls once taken. Backpressure is applied only at the input port of the vector's direction. An uplink vector is taken only when the LLR FIFO has room for every LLR in flight, and a downlink vector only when the TX FIFO has room for the ``P/B`` beats of every downlink vector in flight. ``m_axis_llr_tready`` therefore holds only ``s_axis_rx``, and ``m_axis_tx_tready`` holds only ``s_axis_dl`` (and, in a mixed slot, the start of the uplink part). With the output port ready and weights ready, ``s_axis_rx_tready`` is high for at least one beat in every ``4 / (P/B)`` cycles through every uplink symbol of a slot that is received without a FRAMING event, and ``s_axis_dl_tready`` for at least one beat in every 4 cycles through such downlink symbols. While the block zero-fills a skipped symbol or pads a short one, it can hold ``tready`` low for some tens of cycles. ``m_axis_tx`` then carries ``P/B`` beats in every 4 cycles, one beat per cycle in the reference and wide configurations. A vector can complete one LLR beat for each of up to 16 UEs at once (16 one-layer 256QAM UEs at 16 layers, each filling its 32-LLR beat every 4 vectors), and the LLR FIFO takes such a vector without holding ``s_axis_rx`` while ``m_axis_llr_tready`` is high. Weights are ready in this sense for groups as small as one PRB in every detection mode, because the combiner and the list detector fetch the next group's terms while the current group streams, each on a weight-store port of its own.

After a swap the combiner and the list detector fetch the first group's terms before the slot's first vector can enter the datapath. Each data port keeps taking beats at line rate in that time, into a buffer of 51 beats on ``s_axis_rx`` and 14 on ``s_axis_dl`` in the reference configuration (8 and 7 in the implementation configuration). A source that sends faster than line rate sees ``tready`` fall once its port's buffer is full.

Registers
---------

Registers are 32 bits wide at word addresses. Writes must have ``pstrb`` equal to ``4'b1111``, and a write with any other strobe returns ``PSLVERR`` and changes nothing. ``pprot`` is ignored, and so is ``pstrb`` on reads. An access to an address not listed returns ``PSLVERR``, and a read of it returns zero. Writes to read-only registers are ignored without error. Unused bits read as zero and ignore writes. Except for COMMIT, every access completes with ``pready`` high in its access phase.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Access
     - Meaning
   * - RO
     - Read only.
   * - RW
     - Read and write.
   * - WO
     - Write only. Reads return zero.
   * - W1C
     - Read, and a write of 1 clears the bit. A write of 0 leaves it unchanged.
   * - WC
     - Read, and any write clears the whole register.
   * - page
     - The access reaches the write page (see Pages).

.. list-table::
   :header-rows: 1
   :widths: 10 14 9 16 9 10 32

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - ``0x000``
     - ``ID``
     - ``[31:8]``
     - NAME
     - RO
     - ``0x494C4D``
     - The ASCII characters "ILM". The register reads ``0x494C4D10`` in release 1.0.
   * - 
     - 
     - ``[7:4]``
     - MAJOR
     - RO
     - 1
     - Major version.
   * - 
     - 
     - ``[3:0]``
     - MINOR
     - RO
     - 0
     - Minor version.
   * - ``0x004``
     - ``CONFIG``
     - ``[7:0]``
     - PORTS
     - RO
     - ``P``
     - Receive ports.
   * - 
     - 
     - ``[12:8]``
     - LAYERS
     - RO
     - ``Lmax``
     - Layers.
   * - 
     - 
     - ``[21:13]``
     - PRBS
     - RO
     - ``N``
     - PRBs.
   * - 
     - 
     - ``[26:22]``
     - UES
     - RO
     - 16
     - Descriptors, one per UE.
   * - 
     - 
     - ``[29:27]``
     - QR_LANES
     - RO
     - 2 or 4
     - QR lanes, 2 in the reference and implementation configurations and 4 in the wide one.
   * - ``0x008``
     - ``CTRL``
     - ``[0]``
     - COMMIT
     - WO
     - 0
     - Writing 1 commits the write page (see COMMIT).
   * - ``0x00C``
     - ``STATUS``
     - ``[1:0]``
     - PAGE_STATE[0]
     - RO
     - 0
     - State of page 0 (see Pages).
   * - 
     - 
     - ``[3:2]``
     - PAGE_STATE[1]
     - RO
     - 0
     - State of page 1.
   * - 
     - 
     - ``[5:4]``
     - PAGE_STATE[2]
     - RO
     - 0
     - State of page 2.
   * - 
     - 
     - ``[7:6]``
     - WRITE_PAGE
     - RO
     - 0
     - Write page, 0 while WRITE_PAGE_VALID is clear.
   * - 
     - 
     - ``[8]``
     - WRITE_PAGE_VALID
     - RO
     - 1
     - A write page exists.
   * - 
     - 
     - ``[9]``
     - ACTIVE_VALID
     - RO
     - 0
     - A page is ACTIVE.
   * - 
     - 
     - ``[10]``
     - PENDING_VALID
     - RO
     - 0
     - A page is PENDING.
   * - 
     - 
     - ``[23:16]``
     - ACTIVE_TAG
     - RO
     - 0
     - Slot tag of the ACTIVE page, 0 while none is.
   * - 
     - 
     - ``[31:24]``
     - PENDING_TAG
     - RO
     - 0
     - Slot tag of the PENDING page, 0 while none is.
   * - ``0x010``
     - ``IRQ_STATUS``
     - ``[0]``
     - LATE_JOB
     - W1C
     - 0
     - Set when the event is raised (see Interrupts).
   * - 
     - 
     - ``[1]``
     - OVERFLOW
     - W1C
     - 0
     - Likewise.
   * - 
     - 
     - ``[2]``
     - MALFORMED
     - W1C
     - 0
     - Likewise.
   * - 
     - 
     - ``[3]``
     - FRAMING
     - W1C
     - 0
     - Likewise.
   * - ``0x014``
     - ``IRQ_ENABLE``
     - ``[3:0]``
     - ENABLE
     - RW
     - 0
     - Enable of each ``IRQ_STATUS`` bit, in the same position.
   * - ``0x018``
     - ``DEADLINE``
     - ``[23:0]``
     - CYCLES
     - RW
     - 64000
     - Job deadline in cycles (see Channel estimates).
   * - ``0x01C``
     - ``IDLE_TIMEOUT``
     - ``[23:0]``
     - CYCLES
     - RW
     - 368640
     - Idle cycles of a data port before the slot's symbols of its direction are closed. 0 disables the timeout.
   * - ``0x020``
     - ``MAL_INFO``
     - ``[3:0]``
     - INDEX
     - RO
     - 0
     - Lowest-numbered descriptor dropped by the last commit that raised MALFORMED, 0 for a refused commit.
   * - 
     - 
     - ``[7:4]``
     - REASON
     - RO
     - 0
     - Reason code of that descriptor, or of the refusal (see Descriptors).
   * - 
     - 
     - ``[31:16]``
     - DROPPED
     - RO
     - 0
     - One bit per descriptor dropped by that commit, 0 for a refused commit.
   * - ``0x024``
     - ``LATE_TAG``
     - ``[7:0]``
     - TAG
     - RO
     - 0
     - Tag of the last slot that raised LATE_JOB.
   * - ``0x028``
     - ``LAST_TAG``
     - ``[7:0]``
     - TAG
     - RO
     - 0
     - Tag given by the last successful commit.
   * - 
     - 
     - ``[8]``
     - VALID
     - RO
     - 0
     - Set once a commit has succeeded.
   * - ``0x02C``
     - ``FRAMING_INFO``
     - ``[3:0]``
     - CAUSE
     - RO
     - 0
     - Cause of the last FRAMING event (see Interrupts).
   * - ``0x030``
     - ``SFA_SAT``
     - ``[31:0]``
     - COUNT
     - WC
     - 0
     - Saturated combiner outputs.
   * - ``0x034``
     - ``LLR_CLIP``
     - ``[31:0]``
     - COUNT
     - WC
     - 0
     - Clipped LLRs.
   * - ``0x038``
     - ``TX_CLIP``
     - ``[31:0]``
     - COUNT
     - WC
     - 0
     - Clipped downlink samples.
   * - ``0x03C``
     - ``WEIGHT_SAT``
     - ``[31:0]``
     - COUNT
     - WC
     - 0
     - Saturations inside the weight engine.
   * - ``0x040``
     - ``PAGE_TAGS``
     - ``[7:0]``
     - TAG[0]
     - RO
     - 0
     - Slot tag of page 0, 0 while the page is FREE.
   * - 
     - 
     - ``[15:8]``
     - TAG[1]
     - RO
     - 0
     - Slot tag of page 1, likewise.
   * - 
     - 
     - ``[23:16]``
     - TAG[2]
     - RO
     - 0
     - Slot tag of page 2, likewise.
   * - ``0x044``
     - ``DETECT_SAT``
     - ``[31:0]``
     - COUNT
     - WC
     - 0
     - Saturations inside the list detector.
   * - ``0x048``
     - ``NEXT_TAG``
     - ``[7:0]``
     - TAG
     - RW
     - 0
     - Slot tag of the next successful commit, which increments it modulo 256.
   * - ``0x080``
     - ``SYMBOL_MAP``
     - ``[27:0]``
     - KIND
     - RW, page
     - 0
     - ``[2s+1:2s]`` kind of symbol ``s``: 0 none, 1 downlink, 2 uplink, 3 reserved.
   * - ``0x084``
     - ``GROUP_SIZE``
     - ``[1:0]``
     - CODE
     - RW, page
     - 0
     - 0 for 1 PRB, 1 for 2, 2 for 4. 3 is reserved.
   * - ``0x088``
     - ``SIGMA``
     - ``[15:0]``
     - MANT
     - RW, page
     - 0
     - Mantissa of the noise level sigma.
   * - 
     - 
     - ``[21:16]``
     - EXP
     - RW, page
     - 0
     - Signed exponent of sigma.
   * - ``0x08C``
     - ``ALPHA``
     - ``[15:0]``
     - MANT
     - RW, page
     - 0
     - Mantissa of ``sqrt(alpha)``, the square root of the RZF regularization, in the units of the estimates.
   * - 
     - 
     - ``[21:16]``
     - EXP
     - RW, page
     - 0
     - Signed exponent of ``sqrt(alpha)``.
   * - ``0x090``
     - ``LLR_SCALE``
     - ``[11:0]``
     - SCALE
     - RW, page
     - 256
     - LLR scale in units of 1/256.
   * - ``0x094``
     - ``DL_SCALE``
     - ``[15:0]``
     - SCALE
     - RW, page
     - 32768
     - Downlink output scale in units of 1/32768.
   * - ``0x098``
     - ``POWER_LIMIT``
     - ``[15:0]``
     - LIMIT
     - RW, page
     - 65535
     - Per-port power limit.
   * - ``0x100`` + 8n
     - ``DESC_LO[n]``
     - ``[31:0]``
     - 
     - RW, page
     - 0
     - Descriptor ``n`` (see Descriptors). Bits ``[30:29]`` read as zero.
   * - ``0x104`` + 8n
     - ``DESC_HI[n]``
     - ``[31:0]``
     - 
     - RW, page
     - 0
     - Layer codes of descriptor ``n``.

``CONFIG`` reads ``0x14222820`` in the reference configuration, ``0x14030408`` in the implementation configuration and ``0x24223040`` in the wide configuration. The register map and every field width are the same at every configuration. Page registers take their reset values at reset and again whenever their page is freed. A counter saturates at ``2^32-1``.

Interrupts
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Raised by
   * - 0
     - LATE_JOB
     - A slot's jobs not all retired ``DEADLINE`` cycles after its first accepted estimate beat.
   * - 1
     - OVERFLOW
     - COMMIT with no write page.
   * - 2
     - MALFORMED
     - A dropped descriptor or a refused commit.
   * - 3
     - FRAMING
     - Any framing event of the estimate or data ports.

``FRAMING_INFO`` codes: 1 UNMATCHED, 2 STALE, 3 MISSING, 4 LENGTH (estimate port); 5 NO_SOS, 6 EARLY_SOS, 7 INDEX, 8 SHORT, 9 LONG, 10 TIMEOUT (``s_axis_rx``); 11 DL_NO_SOS, 12 DL_EARLY_SOS, 13 DL_INDEX, 14 DL_LENGTH, 15 DL_TIMEOUT (``s_axis_dl``).

Simultaneous events
-------------------

APB serves one access at a time, so two register writes, or a descriptor write and COMMIT, never meet in one cycle. A read returns the value a register holds in its access cycle, and an update made by the block in that cycle shows from the next cycle. Where internal events meet an access or each other, the outcome is:

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - A write of 1 to an ``IRQ_STATUS`` bit in the cycle that raises the same bit
     - The bit stays set.
   * - A write of 1 to an ``IRQ_STATUS`` bit in the cycle that raises another bit
     - The written bit is cleared and the raised bit is set.
   * - A write to a read-only register in the cycle the block updates it
     - The write is ignored and the update takes effect.
   * - A write to a counter in a cycle with increments
     - The counter holds that cycle's increments.
   * - FRAMING of several ports in one cycle
     - ``FRAMING_INFO`` keeps the cause of the estimate port if it has one, else that of ``s_axis_rx``.
   * - A commit completing in the cycle of a bank swap
     - The swap takes effect first. The committed page becomes PENDING if the swap left no page PENDING.
   * - COMMIT while no page is free, and a swap frees one
     - The commit takes the write page as it stands in the second cycle of its access phase. A page freed by a swap in the first cycle of the access phase or earlier is committed. A page freed later is not seen, and the commit is refused with OVERFLOW.
   * - A page-register write in the cycle a swap frees a page while no page is free
     - The write returns ``PSLVERR`` and changes nothing. The freed page is the write page from the next cycle.
   * - A page-register write and the clearing of a freed page
     - They never meet. A swap clears only the page that was ACTIVE, and writes reach the write page, which is FREE.
   * - A write to ``DEADLINE`` while a slot is timed
     - The running count is compared with the new value from the next cycle.
   * - The last job of a slot retiring in the cycle the deadline count is reached
     - Not late.
   * - Two descriptors dropped by one commit
     - ``MAL_INFO`` keeps the lower index and reason, and the mask shows both.
   * - A descriptor, page-register or ``NEXT_TAG`` write while COMMIT checks the write page
     - Not possible while the requester holds the COMMIT, because ``pready`` stays low until the commit is decided. A requester that abandons a COMMIT breaks the APB protocol. The commit then still completes, and a write made before it is decided can reach the page being checked or ``NEXT_TAG``, with an outcome that depends on the cycle.
   * - A write of ``NEXT_TAG`` while pages are committed
     - The tags of committed pages do not change, and the next successful commit gets the written tag. The block does not check that tags are distinct, so a tag given to two committed pages matches the blocks of both, each while its page is PENDING.
   * - An estimate block offered in the cycle of a swap
     - The block waits with ``s_axis_ce_tready`` low and is taken against the walk of the slot that the swap makes PENDING. It never meets the walk of the slot that leaves PENDING, whose estimates were all loaded before its jobs could retire.
   * - A beat with ``sos`` on a data port while the next slot's estimates are still loading
     - The two are independent. If the port has taken or zero-filled every symbol of its direction in the active slot, or no slot is active, the beat waits with ``tready`` low until the next swap (see Data ports between slots). Otherwise it closes the active slot's symbols of its direction (EARLY_SOS or DL_EARLY_SOS).
   * - Weight refills of the combiner and the list detector in the same cycle
     - Both are served at once. Each reader has its own store and read port in each bank, so neither waits for the other. A refill never meets a weight write, which goes to the other bank, or a swap, which takes place only when no refill of the active slot is open.

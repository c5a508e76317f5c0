Interfaces
==========

This page fixes every interface between units to the signal. Widths are the localparams of
``rtl/include/fv_cfg_derived.vh`` (configuration-derived), ``fv_defs.vh`` (encodings) and
``fv_if.vh`` (record layouts); a record named R has the field layout FV_R_* given there and
width FV_R_W. Values for the two configurations are given where they matter as
"multi-camera / sensor-node". doc/architecture.rst gives the context; memory layouts are in
doc/formats.rst, the belt in doc/belt.rst, algorithms in doc/algorithms-me.rst and
doc/algorithms-coding.rst.

.. contents::
   :local:
   :depth: 1

Conventions
-----------

Names. An interface is named ``<producer>_<consumer>_<what>`` after the unit prefixes (sch,
mem, src, rfc, ime, rfn, fme, md, tq, mc, nbr, dbf, vlc, nal, rc); all its signals carry that
name, whichever side drives them: ``ime_rfn_rec_valid`` and ``ime_rfn_rec_data`` are driven
by ime, ``ime_rfn_rec_ready`` by rfn. Memory-port client interfaces are named after the
client (``fill_mem_ar_valid``). The tables give the direction as *from -> to*.

Records. A ``_data`` signal carries one record, packed as fv_if.vh states: field F at
``[FV_R_F_LSB +: FV_R_F_W]``, array element e at ``[FV_R_F_LSB + e * FV_R_F_W +: FV_R_F_W]``.
A field named MBH holds a whole MB header. Pixel blocks are row-major, x fastest, element 0 at
the least significant bits. An MV is 2 x FV_MV_W bits, x at the low half, quarter-pel, two's
complement. Per-quadrant arrays (REF, MV) use element 2q + l (8x8 quadrant q in raster order,
list l); per-partition arrays (PD, SPT, MVD, MVP) use element k or 2k + l for partition k in
the standard's mbPartIdx order (16x16: 0; 16x8: top 0, bottom 1; 8x16: left 0, right 1; 8x8:
quadrants 0..3). Unused elements are zero; unused REF elements are FV_REFIDX_NONE.

Streams (``_valid``, ``_ready``, ``_data``). A transfer happens on a rising clock edge with
valid and ready both high. Once valid is high, valid and data stay unchanged until the
transfer. Valid and data are driven from registers; valid never depends on ready. Ready may
be combinational from the consumer's registers but never depends on the same interface's
valid or data. Reset clears every valid.

Events (``_valid`` without ready). One-cycle pulses with data valid in the same cycle; the
consumer accepts every pulse. At most one event per cycle per interface.

Read ports. A request stream (valid/ready) returns data with an ``_rvalid`` pulse per
request, in request order, without back-pressure: the requester accepts every response.
The unit page of the serving unit states the latency (doc/refc.rst for belt ports).

Checkers. Every stream, event and credit rule on this page is a concurrent assertion in the
bound checkers of dv/assert (payload stability, no valid drop, release order, counters in
range).

.. _if-handoff:

Stage handoff (ping-pong protocol)
----------------------------------

A stage P hands an MB to stage C through a buffer of two halves (0 and 1) instanced in the
consumer C: one or two synchronous RAMs (fv_ram_1r1w) with the half as the address MSB, the
write port driven by P, the read port used inside C. Small handoffs (ime to rfn) carry the
whole record in the header and have no buffer: a two-entry FIFO in C plays the role of the
two halves.

.. list-table::
   :header-rows: 1
   :widths: 26 14 12 48

   * - Signal
     - Width
     - Dir
     - Meaning
   * - ``<p>_<c>_wr_en``
     - 1
     - P -> C
     - pixel-buffer write strobe
   * - ``<p>_<c>_wr_half``
     - 1
     - P -> C
     - half written; always P's write half ``wh``
   * - ``<p>_<c>_wr_addr``
     - FV_<B>_AW
     - P -> C
     - word address in the half (buffer map B below)
   * - ``<p>_<c>_wr_data``
     - FV_BUF_W (128)
     - P -> C
     - 16 bytes, byte 0 at bits [7:0]
   * - ``<p>_<c>_rw_en``, ``_rw_half``, ``_rw_addr``, ``_rw_data``
     - 1, 1, FV_<R>_AW, FV_<R>_W
     - P -> C
     - result-RAM write (rfn to fme, fme to md), same rules
   * - ``<p>_<c>_hdr_valid``, ``_hdr_ready``, ``_hdr_data``
     - 1, 1, FV_<H>_W
     - P -> C, C -> P, P -> C
     - header record stream; one transfer per half
   * - ``<p>_<c>_rel``
     - 1
     - C -> P
     - one-cycle pulse: the consumer releases its oldest owned half

Ownership and order:

#. Reset: P's write half ``wh`` = 0, C's read half ``rh`` = 0, P's free count = 2.
#. P owns half ``wh`` while its free count is at least 1. It writes the half (any order,
   any number of writes) and then raises ``hdr_valid`` with the header, at the earliest in
   the cycle after its last write to that half. From the cycle ``hdr_valid`` rises P does
   not write that half.
#. The header transfer hands the half to C. P toggles ``wh`` and decrements the free count;
   it may write the other half at once if the free count is still at least 1.
#. C reads a half only between the transfer of its header and its release, in any order.
   C may accept the next header while it still owns the previous half (it then owns both).
#. C releases halves in the order it received them, each with one ``rel`` pulse; C toggles
   ``rh``. P increments its free count in the cycle after the pulse and may write the
   released half from then on.
#. Nothing in a half or its header changes while C owns it. ``hdr_ready`` low only delays
   the handoff; it never discards it.

Buffer maps (16-byte words; FV_SRCW is the source layout: luma row j at word j, Cb rows 2k and
2k + 1 at word 16 + k, Cr rows 2k and 2k + 1 at word 20 + k, each chroma row 8 bytes, the
even row in bytes 0..7):

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Buffer
     - Words per half
     - Map
   * - rfn -> fme region blocks (FV_RFG)
     - 16 / 64
     - words of FV_BRD_W bits, one belt block read each (pixel (i, j) at
       [8 (FV_RD_BLK j + i) +: 8]); region r, block (bx, by) at word r NB + NBS by + bx,
       NBS = 32 / FV_RD_BLK, NB = NBS x NBS (FV_RFG_*)
   * - rfn -> fme source (FV_RFB)
     - 24
     - source, FV_SRCW
   * - rfn -> fme results (FV_RFR)
     - 18 entries
     - entry 9l + pidx (FV_PIDX_*), record FV_RFR
   * - fme -> md pixels (FV_FMB)
     - 24
     - source, FV_SRCW
   * - fme -> md results (FV_FMR)
     - 9 entries
     - entry pidx (FV_PIDX_*), record FV_FMR
   * - md -> tq pixels (FV_MDB)
     - 48
     - source at 0 (FV_SRCW); intra prediction at 24 (FV_SRCW layout); the prediction area
       is written only for intra MBs
   * - tq -> vlc (FV_TVB)
     - 54
     - coefficient block b (FV_CBLK_*): coefficients 8c..8c+7 of its scan order at word 2b + c,
       coefficient i at bits [16 (i mod 8) +: 16]; for I_PCM the samples at 0 in FV_SRCW
       layout instead
   * - tq -> dbf (FV_TDB)
     - 24
     - reconstructed (unfiltered) luma row j at word j; CbCr row j (0..7) at word 16 + j,
       interleaved Cb at even bytes, Cr at odd bytes (the chroma tile row of doc/formats.rst)

Frame-parameter table lookup
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 26 24 12 38

   * - Signal
     - Width
     - Dir
     - Meaning
   * - ``sch_ftab``
     - FV_TAG_N x FV_FTB_W
     - sch -> all
     - entry t at ``[t * FV_FTB_W +: FV_FTB_W]``, layout FV_FTB
   * - ``sch_ftab_vld``
     - FV_TAG_N
     - sch -> all
     - bit t: entry t is valid

Both are registers in sch. An entry changes only while its valid bit is low; it is written
completely before its valid bit rises, and its valid bit rises before the run's first MB
command, group-start event or row QP request. A unit selects an entry with the tag of the MB
it works on (a 4:1 multiplexer) and may register the fields it needs at MB entry. Fields and
readers: doc/architecture.rst, frame-parameter table.

SAMEREF (FV_FTB_SAMEREF, 1 bit, the last field of FV_FTB) tells the units that a B frame's L0
and L1 are one picture. sch sets it at run start as (TYPE = B) and (L0_Y = L1_Y), the 32-bit
descriptor words compared (doc/formats.rst, descriptor layout); a resumed run re-reads the
descriptor and gets the same value. dbf reads it for the boundary strength
(doc/algorithms-coding.rst, Deblocking); no other unit depends on it.

MB command (MB sequencer to src, rfc and nbr)
---------------------------------------------

The MB sequencer in sch produces MB commands in coding order and offers each one on three
independent streams, one per consumer; each stream is in coding order, and a consumer may run
ahead of or behind the others (sch holds a FIFO per stream; doc/sched.rst sizes them).

.. list-table::
   :header-rows: 1
   :widths: 26 14 12 48

   * - Signal
     - Width
     - Dir
     - Meaning
   * - ``sch_src_mbc_valid/ready/data``
     - 1, 1, FV_MBH_W
     - sch -> src
     - MB command; src fetches the MB into a source slot
   * - ``src_sch_room2``
     - 1
     - src -> sch
     - level: src would take two MB commands in a row without waiting for a slot release or a
       fetch: two source slots free, set-up free, row request engine idle (registered state)
   * - ``sch_rfc_mbc_valid/ready/data``
     - 1, 1, FV_MBH_W
     - sch -> rfc
     - MB command; rfc uses it for fill look-ahead and lease bookkeeping
   * - ``sch_nbr_mbc_valid/ready/data``
     - 1, 1, FV_MBH_W
     - sch -> nbr
     - MB command; nbr starts the colocated read (B frames)

The MB header FV_MBH is also the first field of every later stage header:

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Field
     - Width
     - Meaning
   * - TAG
     - FV_TAG_W (2)
     - frame tag (run)
   * - CH, FT
     - FV_CH_W, FV_FTYPE_W
     - copies of the table entry's channel and frame type
   * - MBX, MBY
     - FV_MBX_W, FV_MBY_W (8, 8 / 5, 5)
     - MB column and row in the frame
   * - POS
     - FV_POS_W (16 / 9)
     - coding-order position in the frame (doc/architecture.rst, coding order)
   * - DEPV, DEP
     - 1, FV_POS_W
     - DEPV = 1 when A, B or C is available; DEP = position of the latest-coded available
       neighbor among A and (C if available, else B)
   * - GROW
     - FV_GROW_W (2)
     - row of the MB within its group
   * - AVL
     - FV_AVL_W (4)
     - availability for prediction (inside the frame and the same slice): bit FV_AVL_A
       (x > 0), FV_AVL_B (row above in the slice), FV_AVL_C (B and x < W - 1), FV_AVL_D
       (B and x > 0)
   * - FLG
     - FV_MBF_N (12)
     - flags FV_MBF_*: FRM_FIRST, FRM_LAST, RUN_FIRST, RUN_LAST, GRP_FIRST, GRP_LAST (coding
       order), ROW_FIRST (x = 0), ROW_LAST (x = W - 1), SLC_FIRST (first MB of the slice in
       raster order), SLC_LAST (last MB of the slice in coding order), SLC_ROW0 (MB in the
       slice's first row), QPD (x = 0 and not SLC_ROW0: the MB carries the row's mb_qp_delta)
   * - QP
     - FV_QP_W (6)
     - QP of the MB's row, from rc (rate control below)
   * - STG
     - FV_STG_SLOT_W (4)
     - row staging slot of the MB's row, assigned by sch
   * - BTOP[l]
     - FV_NLIST x FV_BTOP_W
     - belt top BT / 16 of list l's belt used by the MB (BT of doc/belt.rst in units of 16
       luma rows), signed; per group, per row in rows-in-turn order; zero for an unused list

sch dispatches an MB only when: its tag is valid; for the first MB of a row (ROW_FIRST), the row
QP response has arrived; for the first MB of a group (GRP_FIRST), the channel has as many free
staging slots as the group has rows (doc/formats.rst) and the group-start event has been sent;
the ordering rules of doc/architecture.rst hold. Frame start, for the latency target, is the
dispatch cycle of the frame's first MB on the src stream.

Group-start event (sch to rfc)
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 26 14 12 48

   * - Signal
     - Width
     - Dir
     - Meaning
   * - ``sch_rfc_grp_valid/ready/data``
     - 1, 1, FV_GRP_W
     - sch -> rfc
     - start of a group (or of a row in rows-in-turn order)

Fields: TAG, CH, FT; GY0 first MB row of the group; ROWS (1..4); BTOP[l], the belt top BT / 16
of list l (signed; doc/belt.rst's formula from the group's offset d16 of list l); RIT = 1 for
the start of row RROW in rows-in-turn order (each row is a belt segment with its own BT and
the group's d16); RUNF first group of a run; FRMF first group of the frame.

Look-ahead. sch computes d16 of group g + 1 from group g as doc/belt.rst states (only the MBs
of group g before its fixed coding-order point FV_BELT_AVG_EXCL from the end count, in their
final coded form, reported by nbr on ``nbr_sch_mot``) and keeps it in the context RAM. It
sends the event for group g + 1 as soon as those reports have arrived, and in any case before
the first MB command of group g + 1 on ``sch_rfc_mbc``. When the next group belongs to another run
(channel switch), sch sends the event as soon as it has selected that run. rfc starts the
new group's fills after the event, in the order doc/belt.rst gives, while the old group's
last MBs still hold their leases; it never writes a leased column. The event and the MB
commands are two streams; rfc relates them by TAG and GY0.

.. _if-scoreboard:

Neighbor scoreboard
-------------------

.. list-table::
   :header-rows: 1
   :widths: 24 26 14 36

   * - Signal
     - Width
     - Dir
     - Meaning
   * - ``nbr_sb_me_nxt``
     - FV_TAG_N x (FV_POS_W + 1)
     - nbr -> ime
     - per tag t at ``[t (FV_POS_W + 1) +: FV_POS_W + 1]``: 1 + POS of the latest ME-final
       write-back of tag t (md to nbr), 0 if none
   * - ``nbr_sb_cf_nxt``
     - FV_TAG_N x (FV_POS_W + 1)
     - nbr -> md, tq
     - the same for coding-final write-backs (tq to nbr)

Both are registers. A value is published in the cycle after nbr has applied the write-back to
its storage, so a query issued when the value is seen reads the new data. A counter for tag t
returns to 0 in the cycle after the write-back of the MB with FV_MBF_RUN_LAST is applied; it
is then unused until the tag is allocated again.

Wait rule. An MB with DEPV = 0 never waits. Otherwise: ime may use the 16x16 predictor only
when ``nbr_sb_me_nxt[TAG] > DEP``; md sends its context query only when
``nbr_sb_cf_nxt[TAG] > DEP``; tq sends its neighbor total_coeff query only when
``nbr_sb_cf_nxt[TAG] > DEP``. Because write-backs are in coding order, these comparisons
prove that every neighbor is written.

Source queue outputs (src to ime and rfn)
-----------------------------------------

src keeps FV_SRC_SLOTS = 8 slots. A slot is taken when src accepts an MB command and freed by
rfn's release; src fetches at least four MBs ahead of coarse search when slots allow.

.. list-table::
   :header-rows: 1
   :widths: 28 14 12 46

   * - Signal
     - Width
     - Dir
     - Meaning
   * - ``src_ime_mb_valid/ready/data``
     - 1, 1, FV_SUBMB_W
     - src -> ime
     - MB header, slot, the subsampled current MB: 16 pixels of FV_SUBPIX_W (6) bits,
       pixel (i, j) of the 4x4 at element 4j + i (doc/algorithms-me.rst gives the averaging
       and truncation); offered once the slot holds the whole MB
   * - ``src_rfn_rd_en``
     - 1
     - rfn -> src
     - slot read strobe
   * - ``src_rfn_rd_slot``
     - FV_SRC_SLOT_W (3)
     - rfn -> src
     - slot
   * - ``src_rfn_rd_addr``
     - FV_SRCW_AW (5)
     - rfn -> src
     - word in FV_SRCW layout (0..23)
   * - ``src_rfn_rd_data``
     - FV_BUF_W (128)
     - src -> rfn
     - word, FV_SRC_RD_LAT = 1 cycle after ``rd_en``
   * - ``src_rfn_rel_valid``, ``src_rfn_rel_slot``
     - 1, FV_SRC_SLOT_W
     - rfn -> src
     - event: rfn has copied the slot; slots are released in coding order

The full-resolution source then travels with the MB: rfn copies it into the rfn to fme
buffer, fme into the fme to md buffer, md into the md to tq buffer (all in FV_SRCW layout).
Source pixels outside the crop rectangle are edge-replicated by src (doc/formats.rst).

Belt read ports (rfc)
---------------------

Coarse-search subsampled reads (ime):

.. list-table::
   :header-rows: 1
   :widths: 28 14 12 46

   * - Signal
     - Width
     - Dir
     - Meaning
   * - ``ime_rfc_srd_valid/ready/data``
     - 1, 1, FV_SRQ_W
     - ime -> rfc
     - read FV_SRD_PARTS (16 / 4) partitions of 4x2 subsampled pixels
   * - ``ime_rfc_srd_rvalid``
     - 1
     - rfc -> ime
     - response strobe, one per request, in order
   * - ``ime_rfc_srd_rdata``
     - FV_SRD_W (768 / 192)
     - rfc -> ime
     - element k (FV_SPART_W = 48 bits) = partition k, pixel (i, j) (i < 4, j < 2) at bits
       [6 (4j + i) +: 6]

Request fields: LIST (belt); SPX, the partition column of element 0 in frame units of 16
luma pixels (4 subsampled pixels), signed; SPY[k], the row of element k in frame units of 8
luma rows (2 subsampled rows), signed. Element k covers partition column SPX + k, so the
elements are consecutive in x (independent banks) with independently chosen rows; ime forms
its stair-shaped loads this way (doc/algorithms-me.rst gives the load schedule, doc/belt.rst
the banking that makes every such request conflict-free: bank by the ring position of the
tile column, which rfc derives from SPX and the MB's lease). Both B belts share the banks, so a
request reads one list; ime searches L0, then L1. SPX must lie inside the MB's lease and every
element's row inside the belt's rows; an element whose column lies outside the cache's live
columns reads zero (doc/refc.rst, subsampled store), which covers element 3 of the sensor-node
B reads.

Block reads (refinement regions, mode decision, luma MC):

.. list-table::
   :header-rows: 1
   :widths: 28 14 12 46

   * - Signal
     - Width
     - Dir
     - Meaning
   * - ``rfn_rfc_brd_valid/ready/data``
     - 1, 1, FV_BRQ_W
     - rfn -> rfc
     - read one block of FV_RD_BLK x FV_RD_BLK (16 x 16 / 8 x 8) pixels
   * - ``rfn_rfc_brd_rvalid``, ``rfn_rfc_brd_rdata``
     - 1, FV_BRD_W (2048 / 512)
     - rfc -> rfn
     - response in request order; pixel (i, j) at bits [8 (FV_RD_BLK j + i) +: 8]
   * - ``md_rfc_brd_*``
     - as above
     - md <-> rfc
     - P_Skip and direct prediction reads
   * - ``mc_rfc_brd_*``
     - as above
     - mc <-> rfc
     - luma motion-compensation reads

Request fields: LIST; PX and PY, the top-left partition of the block in frame units of 4
pixels (signed). Any partition origin is allowed: the bank interleave makes every aligned
FV_RFC_BANK_SIDE x FV_RFC_BANK_SIDE group of partitions conflict-free, and the cyclic shifter
returns the block in spatial order. A 32x32 region takes 4 reads in the multi-camera
configuration and 16 in the sensor-node configuration. rfc arbitrates the three
block ports and the fill writes (doc/refc.rst gives the priority and latency). Every read
must lie inside the requesting MB's lease; rows outside the frame read the padding the fill
path wrote.

Lease interface
---------------

.. list-table::
   :header-rows: 1
   :widths: 28 14 12 46

   * - Signal
     - Width
     - Dir
     - Meaning
   * - ``ime_rfc_lease_valid/ready/data``
     - 1, 1, FV_LSQ_W
     - ime -> rfc
     - acquire at coarse-search entry: TAG, POS, MBX, MBY
   * - ``mc_rfc_rel_valid``, ``mc_rfc_rel_data``
     - 1, FV_LSR_W
     - mc -> rfc
     - event: release after the MB's last luma MC read has returned (TAG, POS); for an
       intra MB of a P or B frame, when reconstruction starts
   * - ``rfc_sch_fill_valid``, ``rfc_sch_fill_tag``
     - 1, FV_TAG_W
     - rfc -> sch
     - event: one 256-byte reference tile read issued for the frame of the tag (CH_REF_BYTES)

A lease covers, in every belt the frame type uses (P: one; B: L0 and L1), the FT = 2K + 1
tile columns MBX - K .. MBX + K of the MB's belt segment (K = FV_BELT_P_K or FV_BELT_B_K,
doc/belt.rst), all belt rows, and the subsampled-store words of the same columns. The search
clamp keeps every read of the MB inside it. MBs of I frames take no lease and send no
release; every MB of a P or B frame, intra or not, does.

rfc raises ``lease_ready`` for the acquire only when (1) rfc grants the oldest MB command it
has received without a lease (``lease_ready`` does not depend on the acquire's data; ime sends
acquires in coding order, and the bound checker asserts that TAG and POS match),
(2) the entry rule of doc/belt.rst holds (R > MBX + K: every lease column is complete), and (3)
fewer than FV_LEASE_DEPTH (16) leases are held. The handshake is the grant; ime starts the
search after it. Leases are released in coding order; rfc's fill engine never writes a column
covered by a held lease. All subsampled and block reads of an MB (ime, rfn, md, mc) happen
between its grant and its release.

Coarse search to refinement (ime to rfn)
----------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 14 12 46

   * - Signal
     - Width
     - Dir
     - Meaning
   * - ``ime_rfn_rec_valid/ready/data``
     - 1, 1, FV_IRC_W
     - ime -> rfn
     - header-only handoff (two-entry FIFO in rfn)

FV_IRC fields: MBH; SLOT (source slot for rfn's reads); LUSE (bit l: list l searched; P: 01,
B: 11); PMV[l], the 16x16 predictor for ref_idx 0 from nbr (quarter-pel, unclamped); CTR[l],
the clamped search center (full-pel, in quarter-pel units, so its two low bits are zero);
CVLD, CMV and CCOST for candidates 2l + k (k = 0 best, 1 second best of list l): full-pel MV
in quarter-pel units and coarse cost (SAD plus MV cost, saturating). The clamp, the cost and
the choice of refinement centers (which candidates, and whether CTR is refined too) are
doc/algorithms-me.rst's; rfn refines at most FV_NREGION = 4 centers.

Refinement to fractional (rfn to fme)
-------------------------------------

Ping-pong handoff with header ``rfn_fme_hdr_*`` (FV_RFH), region buffer ``rfn_fme_bw_*``
(FV_RFG map; ``_bw_en``, ``_bw_half``, ``_bw_addr`` FV_RFG_AW bits, ``_bw_data`` FV_BRD_W bits:
the block read response as returned), source buffer ``rfn_fme_wr_*`` (FV_RFB map, ``_wr_addr``
FV_RFB_AW bits), result RAM ``rfn_fme_rw_*`` (FV_RFR entries), release ``rfn_fme_rel``. One
block per write keeps the region loads at 16 (multi-camera) or 64 (sensor-node) writes per MB,
within the stage budget. On this handoff only, when its free count is 2 (fme owns no half), rfn
may also start writing half ``wh ^ 1`` for its next header before the header of half ``wh``
transfers; headers stay in half order (doc/fme.rst). fme registers the region-buffer writes: a
``rfn_fme_bw_*`` write lands in fme's banks one cycle after its write cycle, by the edge at
which a header raised in the next cycle can transfer at the earliest, so the ownership rules
above still order every fme read after the writes of its half (doc/fme.rst, Input buffers).

FV_RFH fields: MBH; LUSE; TYP[2], the two partition types kept by the mode filter
(doc/algorithms-me.rst); PMV[l]; RVLD[r], RLST[r] (belt list of region r), RX[r], RY[r]
(top-left pixel of region r in frame coordinates, multiples of 4). Region r is the 32x32
partition-aligned block that rfn read for refinement center r: for center (cx, cy) in full
pels relative to the MB at (X, Y) = (16 MBX, 16 MBY), RX = 4 floor((X + cx - 6) / 4) and
RY = 4 floor((Y + cy - 5) / 4). It contains the 28x26 area [X + cx - 6, X + cx + 21] x
[Y + cy - 5, Y + cy + 20]: the 22x20 refinement area of +/-3 by +/-2 around the center plus
three pixels of 6-tap margin on every side.

FV_RFR entry 9l + pidx (FV_PIDX_*: 16x16, 16x8 top and bottom, 8x16 left and right, 8x8
quadrants 0..3): VLD (set for every partition of the two kept types); REG, the region that holds
the block at MV with its margin (the owning window); MV, the best integer MV (quarter-pel
units); COST (SAD plus MV cost against PMV[l]); NC[8], the costs at the eight integer neighbors
of MV in FV_NC_* order, FV_COST_MAX where a neighbor lies outside the refinement window. The
fractional pattern uses NC (doc/algorithms-me.rst).

Fractional to mode decision (fme to md)
---------------------------------------

Ping-pong handoff with header ``fme_md_hdr_*`` (FV_FMH: MBH, LUSE, TYP[2] the two delivered
partition types, PMV[l]), pixel buffer ``fme_md_wr_*`` (source) and result RAM
``fme_md_rw_*`` (FV_FMR, entry pidx), release ``fme_md_rel``. When the frame's FME field
(FV_FTB_FME, FME_ON of doc/algorithms-me.rst) is 0, fme bypasses the fractional stage: it writes
the refinement results into the same handoff (integer MVs, costs CI, direction as
doc/algorithms-me.rst states), so md sees the same interface either way.

FV_FMR entry pidx: VLD (a partition of a delivered type); PD (FV_PD_L0, FV_PD_L1 or
FV_PD_BI; always L0 in P frames); MV[l], the quarter-pel MV of each list the direction uses
(zero for an unused list); COST, the motion-search cost of the chosen direction. Mode decision
uses the types, directions and MVs and recomputes its own costs with the exact prediction
(doc/algorithms-me.rst, delivered results; doc/algorithms-coding.rst).

Neighbor context interface (nbr)
--------------------------------

nbr holds, per channel in flight, the data of the row above (top-row SRAMs) and of the left
MB of each group row; doc/nbr.rst decides the storage. All responses are computed from the
stored data at the time the query is served; the scoreboard wait makes that data final.
Queries of one interface are served in order. md sends exactly one context query per MB, in
coding order; for a B frame it consumes the MB's colocated record. nbr accepts an MB's
coding-final write-back only after md's ME-final write-back of the same MB.

.. list-table::
   :header-rows: 1
   :widths: 28 16 12 44

   * - Signal
     - Width
     - Dir
     - Meaning
   * - ``ime_nbr_pq_valid/ready/data``
     - 1, 1, FV_MBH_W
     - ime -> nbr
     - 16x16 predictor query for the coarse center
   * - ``ime_nbr_pr_valid/ready/data``
     - 1, 1, FV_NPR_W
     - nbr -> ime
     - PMV[l] per list (ref_idx 0, 16x16 median prediction as the standard's clause
       8.4.1.3 from ME-final data); FIN; PMV[1] is 0 unless the frame is B
   * - ``md_nbr_cq_valid/ready/data``
     - 1, 1, FV_MBH_W
     - md -> nbr
     - context query, sent after the coding-final wait
   * - ``md_nbr_cr_valid/ready/data``
     - 1, 1, FV_NCR_W
     - nbr -> md
     - FIN; SKMV (P_Skip MV, clause 8.4.1.1); DREF[l] and DMV[2q + l] (B spatial direct,
       clause 8.4.1.2.2, with direct_8x8_inference and the colocated data; MVs are the
       final per-quadrant MVs, zero where colZeroFlag applies); I4A, I4B (neighbor
       Intra4x4 modes, 2 where the neighbor is available but not Intra4x4); pixel edges TOP,
       TRT, TLY, LFT, TCB, TCR, LCB, LCR, TLCB, TLCR (unfiltered reconstruction of B, C, D,
       A); fields of unavailable neighbors (FV_MBH_AVL) are zero; SKMV is 0 unless the frame
       is P; DREF is FV_REFIDX_NONE and DMV 0 unless it is B
   * - ``md_nbr_mq_valid/ready/data``
     - 1, 1, FV_NMQ_W
     - md -> nbr
     - MVP query: MBH, PT, and the candidate REF[2q + l], MV[2q + l] of the current MB
   * - ``md_nbr_mr_valid/ready/data``
     - 1, 1, FV_NMR_W
     - nbr -> md
     - MVP[2k + l] for partition k and list l (clause 8.4.1.3 with the directional rules
       for 16x8 and 8x16), using the current MB's own earlier partitions from the query;
       MVP[2k + l] is 0 when REF of the partition's first quadrant for list l is
       FV_REFIDX_NONE
   * - ``md_nbr_wm_valid/ready/data``
     - 1, 1, FV_NWM_W
     - md -> nbr
     - ME-final write-back: MBH, MBK, REF, MV (direct and skip MBs: the derived MVs; intra:
       REF = FV_REFIDX_NONE, MV = 0), I4M (Intra4x4 modes, luma4x4BlkIdx order; 2 for
       other kinds)
   * - ``tq_nbr_wc_valid/ready/data``
     - 1, 1, FV_NWC_W
     - tq -> nbr
     - coding-final write-back: MBH, PCM (coded as I_PCM), NNZ[24] (total_coeff as CAVLC's
       nC uses it: 16 for I_PCM, 0 for skip and for blocks not coded; luma of Intra16x16 is
       the AC block count), reconstructed edges EBY, ERY, EBCB, EBCR, ERCB, ERCR
   * - ``tq_nbr_nq_valid/ready/data``
     - 1, 1, FV_MBH_W
     - tq -> nbr
     - neighbor total_coeff query, after the coding-final wait
   * - ``tq_nbr_nr_valid/ready/data``
     - 1, 1, FV_NNR_W
     - nbr -> tq
     - NA[8] (A's right-column blocks, rows top down: luma 0..3, Cb 0..1, Cr 0..1), NB[8]
       (B's bottom-row blocks, left to right, same order); zero where unavailable
   * - ``nbr_sch_mot_valid``, ``nbr_sch_mot_data``
     - 1, FV_MOT_W
     - nbr -> sch
     - event per coding-final write-back (P and B frames): TAG, POS, MBY, INTER (inter in
       the final coded form), PF[l] (predFlagLX of the top-left 4x4 block), MVY[l] (its
       vertical MV); sch computes the belt offset d16 from these (doc/belt.rst)

ME-final versus coding-final. The coarse predictor (PMV) uses the ME-final data, i.e. mode
decision's choice, and ignores a later I_PCM fallback, so it does not depend on whether the
neighbor has passed reconstruction. Everything md and tq use (SKMV, direct, MVP, I4A/I4B,
pixel edges, total_coeff) uses coding-final data: a neighbor that fell back to I_PCM is intra
for them. nbr keeps the PCM flag apart from the motion data for this reason.

FIN. nbr sets FIN = 1 when DEPV = 0 or the scoreboard count for the query's kind passes DEP
at service time. ime sends its predictor query at MB entry; on FIN = 0 it waits for
``nbr_sb_me_nxt[TAG] > DEP`` and queries again. md and tq query only after their wait, so FIN
is 1 for them (a checker asserts it).

Colocated data. For an I or P frame nbr writes each MB's colocated record (client COLW, at
COLW + 16 x (MBY x W + MBX), layout doc/formats.rst) after the coding-final write-back. For a
B frame nbr reads the colocated record of each MB (client COLR) when it receives the MB
command, so it is present before md's context query.

Mode decision to reconstruction (md to tq)
------------------------------------------

Ping-pong handoff with header ``md_tq_hdr_*`` (FV_MDR), pixel buffer ``md_tq_wr_*`` (FV_MDB
map), release ``md_tq_rel``.

FV_MDR fields: MBH; MBK (FV_MBK_*); PT, PD[k], SPT[k] (inter); REF[2q + l], MV[2q + l] (the
final MVs per quadrant, for skip and direct the derived ones); MVD[2k + l] (MV minus the
exact MVP, for every coded partition and list; zero for skip and direct); I16M; I4C[16]
(coded Intra4x4 modes: bit 3 prev_intra4x4_pred_mode_flag, bits 2..0
rem_intra4x4_pred_mode); CIM (chroma mode, intra MBs). For intra MBs the buffer holds the
final intra prediction (for Intra4x4 computed in md's 4x4 loop from its own reconstruction,
which tq reproduces exactly). For P_Skip md also fills MVD[0] with the skip MV minus the
16x16 MVP (MVP query with PT = 16x16), which tq needs if it converts the MB.

The carrier rule (doc/algorithms-coding.rst) is applied in tq: tq keeps, per group row, whether
the row's carrier has been found; the first MB of a later row of a slice (FV_MBF_QPD) is the
first candidate, and a candidate that becomes I_PCM passes the role to the next MB of the
row. tq converts a carrier P_Skip to P_L0_16x16, B_Skip to B_Direct_16x16 and any zero-cbp
carrier to coded_block_pattern 16 before the bit bound. In the MBH copies tq sends on
(to vlc, dbf and nbr) FV_MBF_QPD is set on the actual carrier only; vlc marks the
mb_qp_delta insertion point (QPD_POS) for the MB with that bit.

Inside tq, stage 6a (mc) issues the chroma reference reads (client CFETCH) for the MVs of the
header as soon as the header arrives; doc/tq.rst fixes the internal handoff to 6b.

Chroma reads for mode decision (md to mc)
-----------------------------------------

md has no memory client; its skip test reads the exact chroma reference of the P_Skip and
direct candidates through mc's chroma fetch (client CFETCH). doc/mc.rst (Chroma reads for mode
decision) gives the service and its timing.

.. list-table::
   :header-rows: 1
   :widths: 28 22 10 40

   * - Signal
     - Width
     - Dir
     - Meaning
   * - ``md_mc_crd_valid/ready/data``
     - 1, 1, 1 + FV_TAG_W + 2 (FV_PIX_X_W - 1)
     - md -> mc, mc -> md, md -> mc
     - request: LIST at bit 0, TAG, then CX and CY (signed, FV_PIX_X_W - 1 bits each): the
       top-left integer chroma sample of a 9 x 9 area
   * - ``md_mc_crd_rvalid``, ``md_mc_crd_rdata``
     - 1, 144
     - mc -> md
     - nine beats per request, in request order, without back-pressure: beat r holds Cb
       samples 0..8 of area row r at [71:0] (sample i at [8 i +: 8]) and Cr at [143:72]

Samples are clamped to the coded picture as for mc's own chroma. ``md_mc_crd_ready`` does not
depend on ``md_mc_crd_valid``. mc observes md's header stream ``md_tq_hdr_*`` (it does not
change it) to start its own luma and chroma fetch one tq period early (doc/mc.rst).

Reconstruction to CAVLC (tq to vlc)
-----------------------------------

Ping-pong handoff with header ``tq_vlc_hdr_*`` (FV_TVH), buffer ``tq_vlc_wr_*`` (FV_TVB map),
release ``tq_vlc_rel``.

FV_TVH fields: MBH; MBK (final: FV_MBK_IPCM after a fallback); PT, PD, SPT, REF, MVD; I16M;
I4C; CIM; CBP (coded_block_pattern: bits 3..0 luma 8x8, bits 5..4 chroma 0..2); NNZ[b] for
each coefficient block b (FV_CBLK_*), total_coeff of the levels in the buffer; NA[8], NB[8]
from nbr (neighbor total_coeff for nC; availability in MBH AVL). Levels are FV_LEVEL_W-bit
two's complement in the standard's zig-zag scan order; AC-only blocks (Intra16x16 AC, chroma
AC) hold zero at scan index 0. For I_PCM the buffer holds the 384 source samples.

Reconstruction to deblocking (tq to dbf)
----------------------------------------

Ping-pong handoff with header ``tq_dbf_hdr_*`` (FV_TDH), buffer ``tq_dbf_wr_*`` (FV_TDB map),
release ``tq_dbf_rel``.

FV_TDH fields: MBH (QP is the MB's QP_Y; dbf applies qP = 0 for I_PCM itself); MBK (final);
REF[2q + l], MV[2q + l] (boundary strength compares reference pictures per list and MVs per
quadrant); NZ[16] (luma 4x4 block has non-zero coefficients, luma4x4BlkIdx order). The
buffer holds the unfiltered reconstruction. tq sends each MB to vlc and dbf independently.

Deblocking to the memory port (tile writes, save and restore)
-------------------------------------------------------------

dbf writes each MB's filtered luma tile (256 bytes at RECY + 256 x (MBY x W + MBX)) and CbCr
tile (128 bytes at RECC + 128 x (MBY x W + MBX)) through client RECW, every byte once per frame,
when no later edge filtering can change it: in one burst (FV_TILE_Y_BEATS, FV_TILE_C_BEATS
beats) when no MB below filters across the MB's bottom edge, otherwise in two, rows 0..11
(CbCr 0..5) once the MB's right neighbor is filtered and rows 12..15 (CbCr 6, 7) once the MB
below is (doc/dbf.rst fixes the order and the lag; doc/formats.rst the tile layout). When the frame has
DIDC = 0, at the last MB of a run that does not end the frame (FV_MBF_RUN_LAST without
FV_MBF_FRM_LAST) dbf saves the bottom-row state of every MB column to DBSV through client
DBSV, and before the first MB row of a run with FV_FTB_RUNR = 1 is deblocked it restores it
(the deblocking save area of doc/formats.rst). dbf reports the
run done after every tile and save write of the run has its response.

CAVLC, row staging and the NAL packer
-------------------------------------

vlc writes the bits of each MB (RBSP, without emulation prevention, without mb_skip_run at
the row's ends) into the staging slot STG of its row through client STGW (slot address
STGB + slot x STGSZ, layout in doc/formats.rst, including the I_PCM alignment points and
the mb_qp_delta insertion point). A row whose body exceeds the slot (STGSZ minus the header and
the I_PCM point table) sets RWF_OVF, reports ``vlc_sch_ovf`` and writes nothing past the slot. vlc
reads the register copy ``sch_reg_ch_en`` (CH_CTRL.EN, one bit per channel): at its rising edge
the channel's row counter SEQ (slot header, doc/formats.rst) is 0, so the first row after the
enable carries SEQ 0.

.. list-table::
   :header-rows: 1
   :widths: 28 14 12 46

   * - Signal
     - Width
     - Dir
     - Meaning
   * - ``vlc_nal_row_valid/ready/data``
     - 1, 1, FV_ROWR_W
     - vlc -> nal
     - row done, sent after the write responses of all the row's staging writes
   * - ``vlc_rc_sz_valid``, ``vlc_rc_sz_data``
     - 1, FV_RCS_W
     - vlc -> rc
     - event: coded size of each MB, in coding order
   * - ``vlc_sch_ovf_valid``, ``vlc_sch_ovf_tag``
     - 1, FV_TAG_W
     - vlc -> sch
     - event: staging slot overflow
   * - ``nal_sch_free_valid``, ``_ch``, ``_slot``
     - 1, FV_CH_W, FV_STG_SLOT_W
     - nal -> sch
     - event: staging slot freed (row packed or discarded)
   * - ``nal_sch_sdn_valid/ready/data``
     - 1, 1, FV_SDN_W
     - nal -> sch
     - slice done (after its last write response): CH, TAG, WPTR, RLAST (last slice of the
       run), ABT
   * - ``nal_sch_stall_valid``, ``nal_sch_stall_ch``
     - 1, FV_CH_W
     - nal -> sch
     - event: the channel's bitstream ring is full (ring-stall interrupt)

FV_ROWR fields, the same values vlc writes into the slot header (doc/formats.rst), so nal can
start a row without reading the header first: TAG, CH, MBY, STG; NBITS (body bits); LEAD,
TRAIL (skipped MBs before the first and after the last coded MB; a row without coded MB has
LEAD = W, TRAIL = 0, NBITS = 0); CARR, QPDP (the row has a carrier whose mb_qp_delta the
packer inserts at body bit QPDP; slot QPD_POS); PCMN (number of byte-align points, one after
each I_PCM mb_type, whose body bit offsets are the slot's I_PCM point table, slot PCM_COUNT);
QP (row QP), ENDQP (slot END_QP, equal to QP; the packer tracks QP_Y itself); FLG (FV_RWF_*).
Rows of different rows of a slice arrive in coding order; nal joins them
in raster order per slice (SLC_ROW0 to SLC_LAST), serves channels in slice order, reads the
slots through client STGR and writes the ring through client BSW. doc/algorithms-coding.rst
gives the join, the header syntax and emulation prevention. ``vlc_nal_row_ready`` is always 1
(a slot holds one record until freed); nal frees slots in slot order per channel. nal reads the
register copies ``sch_reg_ch_en`` (rise: empty the channel's queue, STG_RD 0),
``sch_reg_stg_cnt``, ``sch_reg_bs_base``, ``sch_reg_bs_size``, ``sch_reg_bs_rd_ptr`` and
``sch_reg_bs_size_wr``. Slice-table records are written on client BSW with TAGV = 1.

.. _if-rc:

Rate control
------------

.. list-table::
   :header-rows: 1
   :widths: 28 14 12 46

   * - Signal
     - Width
     - Dir
     - Meaning
   * - ``sch_rc_rq_valid/ready/data``
     - 1, 1, FV_RCQ_W
     - sch -> rc
     - row QP request when the row's first MB is next to dispatch: TAG, CH, FT, POS (of
       the row's first MB), MBY, FRM0, SLC0
   * - ``rc_sch_qp_valid/ready/data``
     - 1, 1, FV_QP_W
     - rc -> sch
     - the row's QP, one response per request, in order
   * - ``vlc_rc_sz_*``
     - see above
     - vlc -> rc
     - coded sizes (BITS = macroblock_layer bits, 0 for skipped MBs)

K-position rule (doc/algorithms-coding.rst, the row QP and the K rule, is the definition). rc
answers the request for the row whose first MB has coding-order index G (counted across the
channel's frames since the last IDR reset) only when it has counted the sizes of exactly the MBs
with index 0 .. G - FV_RC_K, and no later one (FV_RC_K = 32, larger than the number of MBs
between dispatch and size report, so the wait is a safeguard that almost never stalls
dispatch). rc holds the rate-control fields of each channel's context
record (RC_*, doc/formats.rst) in its own per-channel storage, as nal holds the packer fields;
nothing is transferred on preemption. rc maps POS to its coding-order index G since the last
reset (doc/algorithms-coding.rst) from the frame sizes in the table.

.. _mem-clients:

Memory-port client interface
----------------------------

Each client has its own port. ``<c>`` is the client name below.

.. list-table::
   :header-rows: 1
   :widths: 28 16 10 46

   * - Signal
     - Width
     - Dir
     - Meaning
   * - ``<c>_mem_ar_valid/ready/data``
     - 1, 1, FV_MRQ_W
     - client -> mem
     - read request: ADDR, LEN (beats - 1), CH, TAG, TAGV, CLI
   * - ``mem_<c>_r_valid``, ``_r_ready``
     - 1, 1
     - mem -> client, client -> mem
     - read data beat handshake
   * - ``mem_<c>_r_data``, ``_r_last``, ``_r_resp``
     - FV_MEM_DATA_W, 1, FV_MRSP_W
     - mem -> client
     - data, last beat of the burst, response (FV_MRSP_*)
   * - ``<c>_mem_aw_valid/ready/data``
     - 1, 1, FV_MRQ_W
     - client -> mem
     - write request
   * - ``<c>_mem_w_valid/ready``
     - 1, 1
     - client -> mem, mem -> client
     - write data beat handshake
   * - ``<c>_mem_w_data``, ``_w_strb``, ``_w_last``
     - FV_MEM_DATA_W, FV_MEM_STRB_W, 1
     - client -> mem
     - data, byte strobes, last beat
   * - ``mem_<c>_b_valid``, ``mem_<c>_b_resp``
     - 1, FV_MRSP_W
     - mem -> client
     - event: write response, one per write request, in order

Rules:

* Bursts are INCR of FV_MEM_LEN_W-coded length (1..32 beats) of FV_MEM_BEAT_B bytes, the
  address beat aligned, and never cross a 4 KB boundary. CLI is the port's constant; it is the
  AXI ID.
* Reads return in request order per client, exactly LEN + 1 beats, ``r_last`` on the final
  one. mem issues a read on AXI only when the client's return buffer (in mem) has room for
  the whole burst and fewer than CFG_MAX_RD_OUT (32 / 4) reads are outstanding; R data is
  therefore always accepted, and a client holding ``r_ready`` low delays only itself. The
  return-buffer depth per client is doc/mem.rst's (at least one maximum burst).
* A write's data beats follow its request: the client presents beat 0 no earlier than the
  request's transfer and sends exactly LEN + 1 beats, ``w_last`` on the final one. mem
  accepts a write request only with a write slot: of the CFG_MAX_WR_OUT (16 / 4) slots,
  FV_WR_RSV_REC (4 / 1) are reserved for RECW and FV_WR_RSV_BS (4 / 1) for STGW and BSW;
  other writes use the rest.
* Response tracking: a client that keeps a record per request until its response (a tag or
  length FIFO, a count) offers a request only while that record has room. mem does not bound
  a client's requests without a response by CFG_MAX_RD_OUT or CFG_MAX_WR_OUT: requests of an
  aborted frame complete locally behind the client's AXI bursts (one write client may have
  ORD_DEPTH + 3 requests without a response, doc/mem.rst, checkers), and AXI sets no bound on the
  response latency.
* Regulators: mem gates the requests of channel CH with its token bucket (rate and depth in
  bytes, doc/registers.rst); AxQOS comes from the channel's class register.
* Errors: an SLVERR or DECERR response is passed to the client (``r_resp`` on every beat of
  the burst, ``b_resp``) and reported on ``mem_sch_err``: once per frame (its first error,
  doc/mem.rst, error routing) for TAGV = 1, where sch aborts that frame. For DESC (TAGV = 0) a failing descriptor read completes that descriptor
  with FV_ST_BUS_ERR, and a failing status write is only captured in CH_ERR_* (doc/sched.rst).
* Aborted frames: requests with TAGV = 1 and ``sch_abort[TAG]`` set that mem has not issued
  complete locally with FV_MRSP_DROP (reads: zero data, full beat count).

.. list-table::
   :header-rows: 1
   :widths: 10 8 10 10 62

   * - Client
     - ID
     - Unit
     - R / W
     - Traffic
   * - desc
     - 0
     - sch
     - R, W
     - descriptor reads, status writes (TAGV = 0 for ring reads)
   * - src
     - 1
     - src
     - R
     - source rows of the MB (luma and chroma planes, stride, crop)
   * - fill
     - 2
     - rfc
     - R
     - luma reference tiles for the belt (one 256-byte tile per burst)
   * - cfetch
     - 3
     - mc
     - R
     - chroma reference tiles for the final MVs
   * - colr
     - 4
     - nbr
     - R
     - colocated records (B frames)
   * - colw
     - 5
     - nbr
     - W
     - colocated records (I, P frames)
   * - recw
     - 6
     - dbf
     - W
     - reconstructed luma and chroma tiles
   * - dbsv
     - 7
     - dbf
     - R, W
     - deblocking save and restore
   * - stgw
     - 8
     - vlc
     - W
     - row staging writes
   * - stgr
     - 9
     - nal
     - R
     - row staging reads
   * - bsw
     - 10
     - nal
     - W
     - bitstream ring writes

Error report:

.. list-table::
   :header-rows: 1
   :widths: 28 14 12 46

   * - Signal
     - Width
     - Dir
     - Meaning
   * - ``mem_sch_err_valid/ready/data``
     - 1, 1, FV_MERR_W
     - mem -> sch
     - CLI, CH, TAG, TAGV, WR, RESP, ADDR of a burst that returned SLVERR or DECERR; mem
       keeps at most one pending report per client and counts the ones it drops
       (doc/mem.rst)

Abort, status and frame done
----------------------------

.. _if-frame-done:

.. list-table::
   :header-rows: 1
   :widths: 28 14 14 44

   * - Signal
     - Width
     - Dir
     - Meaning
   * - ``sch_abort``
     - FV_TAG_N
     - sch -> all
     - level, bit t: frame of tag t is aborted; set by sch, cleared at the tag's retirement
   * - ``dbf_sch_done_valid``, ``_tag``
     - 1, FV_TAG_W
     - dbf -> sch
     - event: all tile and save writes of the run have their responses
   * - ``nbr_sch_done_valid``, ``_tag``
     - 1, FV_TAG_W
     - nbr -> sch
     - event: all colocated writes of the run have their responses (for B frames, sent after
       the coding-final write-back of the run's last MB)
   * - ``nal_sch_sdn_*`` with RLAST = 1
     - see above
     - nal -> sch
     - the run's last slice is published (or discarded, ABT = 1)
   * - ``mem_sch_err_merged``
     - 8
     - mem -> sch
     - saturating count of bus-error events merged into an earlier report (a later error of a
       frame that has reported one, or an untagged error of a channel whose report is
       pending, doc/mem.rst); each such error reaches its client in the response code and its
       frame is aborted by the earlier report
   * - ``sch_ftab_vld``
     - FV_TAG_N
     - sch -> mem
     - level, bit t: the frame-parameter table entry of tag t is valid; mem releases the
       error state of a tag while it is 0 (doc/mem.rst, error routing)
   * - ``sch_reg_soft_rst``
     - 1
     - sch -> mem
     - level: CTRL.SOFT_RST pending; mem's ``sch_drain`` (doc/mem.rst, soft-reset drain)
   * - ``mem_idle``
     - 1
     - mem -> sch
     - level, registered: nothing queued or outstanding in the memory port; the soft-reset
       sequence waits for it before it releases the units

sch retires a tag after the three done reports; it then writes the frame's status word
(STAT0.CODE = FV_ST_*, doc/formats.rst) when the run ends the frame or the frame was
aborted, raises the interrupts and clears the abort bit. Causes: mem's error report
(FV_ST_BUS_ERR, with CLIENT, RESP, WRITE and the address), ``vlc_sch_ovf`` (FV_ST_STG_OVF),
a software abort of the channel (FV_ST_ABORTED: every valid tag of the channel). The first
cause is kept. Descriptor checks (FV_ST_BAD_DESC, FV_ST_NEED_IDR) and FV_ST_SKIPPED_LATE
complete a frame before any tag is allocated.

Channel configuration to units
------------------------------

Per-channel configuration that is not per frame (ring base, size and software read pointer
for nal; regulator and QoS settings for mem; rate-control targets for rc) is read by the units
from sch's register outputs, core-domain registers that software changes only as
doc/registers.rst allows. doc/registers.rst names those outputs (``sch_reg_*``).

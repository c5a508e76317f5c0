Rate control (rc)
=================

This page is the microarchitecture of rtl/rc (modules ``fv_rc_*``). The arithmetic is that of
doc/algorithms-coding.rst (rate control: state, MB size and counting, the row QP and the K
rule, reset); the interfaces are those of doc/interfaces.rst (rate control, CAVLC row staging
for ``vlc_rc_sz``, frame-parameter table lookup) and the register copies of
doc/sched_regs.rst (outputs to other units).

.. contents::
   :local:
   :depth: 1

Modules
-------

.. list-table::
   :header-rows: 1
   :widths: 18 16 66

   * - Module
     - Latency
     - Function
   * - ``fv_rc``
     - see below
     - unit top: request sequencer, per-channel frame records and rate state, counting at
       requests and in the background
   * - ``fv_rc_sizeq``
     - 1 cycle read
     - per-channel size queues (SIZE_Q) in one fv_ram_1r1w, FV_RC_K entries per channel
   * - ``fv_rc_mul``
     - 25 cycles
     - sequential signed x unsigned multiply, 36 x 24 bits, one adder of 37 bits

Frame records (per channel)
---------------------------

A channel codes one frame at a time (doc/sched.rst: a channel's next frame starts after the
previous one's status write), so rc keeps one frame record per channel. At a request with
FRM0 = 1 (the first row of a frame) rc samples, for the request's channel: ``RC_MODE`` and the
registers of the frame type (``RC_QP_X``, ``RC_TGT_MB_X``), ``RC_QP_MIN``, ``RC_QP_MAX``,
``RC_DQP_ROW``, ``RC_GAIN``, and from the frame-parameter table entry of the request's tag QP,
QPOVR, MBWM1 and MBHM1; and sets the frame's base index B (the coding-order index of the
frame's first MB since the last reset) to the channel's next-frame base NB. NB then advances by
the frame's MB count (MBWM1 + 1) x (MBHM1 + 1), modulo 2^16. The coding-order index of MB POS of
the frame is G = B + POS (mod 2^16). A run that resumes a preempted frame (a new tag, its first
request with FRM0 = 0) keeps the channel's record. A frame counts its sizes (the *count* flag)
when RC_MODE is CBR or VBR and QPOVR is 0; VBR frames clamp VBUF at zero.

The frame record also holds the positions q(0, r), r = 1..3, of each row's first MB inside a
group (doc/architecture.rst, coding-order position), computed at FRM0 with the group skew S
(W when the rows are coded in turn)::

    q(0, r) = sum over d = 1..r of ( Min(d S, W) + [d S <= W - 1] )

A tag is *fresh* from its channel's first request under it; the FRM0 request of an IDR frame
(IDR of its frame-parameter table entry, not the frame type: a non-IDR I frame resets nothing)
resets the channel (VBUF = 0, N_DONE = 0, NB = 0 before the frame's base is taken, the channel's
size queue emptied, FIRST = 1) and makes every other tag of the channel stale; a size report of a
stale tag is discarded on arrival.

Size reports
------------

``vlc_rc_sz`` is an event stream, one report per MB in coding order, accepted every cycle. A
report of a fresh tag is written into the queue of its channel (the report's CH) as the value
to add to VBUF, ``D = 16 x BITS - RC_TGT_MB_X`` (26 bits, signed, from the channel's frame
record), with the record's count and VBR flags. The queue keeps at most FV_RC_K entries per channel; the K rule keeps it below
that (doc/algorithms-coding.rst), and the bound checker asserts it is never full at a write.

Request sequence
----------------

Requests (``sch_rc_rq``) are served one at a time, in order; responses (``rc_sch_qp``) leave
from a register, one per request, in order. For a request of index G on channel c:

#. Next row start: the request's row is row r = MBY mod 4 of its group; the group's first MB
   has index G0 = G - q(0, r) and the group R = Min(4, H - (MBY - r)) rows. The channel's next
   row start has index NX = G0 + q(0, r + 1) when r + 1 < R, else G0 + R W (the next group's,
   or the next frame's, first MB). Every row start after this request has an index of at least
   NX, so every size of index up to NX - FV_RC_K may be counted from now on without changing
   any QP (the K rule of doc/algorithms-coding.rst): rc sets the channel's counting limit to
   NX - FV_RC_K.
#. Count: while ``G - N_DONE`` (16-bit difference, signed) is at least FV_RC_K, the oldest
   entry of c's queue is read (waiting while the queue is empty) and counted: when its count
   flag is set ``VBUF = SAT36(VBUF + D)`` and, for VBR, ``VBUF = max(VBUF, 0)``; N_DONE
   advances by one in every case. One entry every two cycles (read, then add).
#. Multiply: for CBR and VBR without QPOVR, ``P = VBUF x RC_GAIN`` in fv_rc_mul, then
   ``dq = Clip3(-51, 51, P >> 32)`` (arithmetic shift: floor).
#. QP: fixed mode ``Min(RC_QP_X, 51)``; QPOVR the descriptor's QP; otherwise
   ``Clip3(RC_QP_MIN, RC_QP_MAX, RC_QP_X + dq)``, then, unless FIRST, the clamp to
   ``QP_PREV +/- RC_DQP_ROW``, then, unless the row is the first of its slice (SLC0), the clamp
   to ``QP_SLICE +/- 12``; one clamp per cycle.
#. Respond: QP_PREV = QP, FIRST = 0, QP_SLICE = QP when SLC0; FIRST is set at every FRM0
   request before its computation.

A request takes 9 cycles (12 at FRM0) plus two per size counted at the request, plus 25 for the
multiply in CBR and VBR. A request comes at most once per MB row, that is once per at least one
MB of 200 cycles per stage, so the sequence keeps up with any frame width.

Background counting. While no request is offered, rc counts, two cycles per size, the oldest
queued size of the lowest channel whose N_DONE is at most its counting limit (the limit is
cleared by the channel's IDR reset and set again by its next request). Sizes therefore leave
the queue as soon as the K rule allows, and a channel's queue holds at most the sizes of MBs
with index above NX - FV_RC_K that have returned, fewer than FV_RC_K when the pipeline holds
fewer than FV_RC_K MBs between dispatch and size report (doc/algorithms-coding.rst).

Storage
-------

Per channel: VBUF (36 bits), N_DONE (16), NB (16), the counting limit (16) and its valid bit,
QP_PREV (6), QP_SLICE (6), FIRST, the frame record above with the base B and the row-start
positions, and the queue pointers; per tag: the fresh bit and the channel; the size queues: one
fv_ram_1r1w of NUM_CH x FV_RC_K words of 28 bits (D, count, VBR). Preemption moves nothing:
the state stays per channel (doc/formats.rst, context RAM).

Checkers
--------

dv/assert/rc: stream rules of ``sch_rc_rq`` and ``rc_sch_qp`` (payload stable while valid),
one response per request in order, the size queue never written when full, QP outputs at most
51.

Design
======

The detector is a fixed schedule. The input aligner admits at most one RE per
slot of three cycles, and from the admission to the output buffer every unit is
a fixed-latency pipeline that never stalls. Backpressure on the LLR stream stops
admission, never the pipeline. This page describes the units and the signals
between them. The types are in ``rtl/lcw_pkg.sv`` and the wiring in
``rtl/lcw_top_mimo.sv``.

Units
-----

::

   s_axis_ch -> lcw_align -> lcw_qr (factorization store, 16 records) --+
   s_axis_rx -> lcw_align ----------------------------------------------+-> lcw_rot
   lcw_rot -> lcw_top -> lcw_lower x3 -> lcw_chyp -> lcw_llr -> lcw_pack -> m_axis_llr
   s_axil <-> lcw_regs <-> lcw_ctrl (contexts, credits, slot line, flush)

==========  ===============================================================
Module      Job
==========  ===============================================================
lcw_regs    AXI4-Lite slave, shadow descriptor, commit checks, status,
            interrupts, errors
lcw_ctrl    Job contexts, output credits, the slot line and its taps, flush
lcw_align   Both input streams, job framing, group pairing, admission, errors
lcw_qr      Channel scaling, ordering, QR, the factorization store
lcw_rot     Record buffers, Q^H y per RE, the per-RE sideband
lcw_top     Top position: parent and child ranks, slot map, first PEDs
lcw_lower   One lower position per instance: cancellation, slicing, PEDs
lcw_chyp    List minimum, flip paths, decision and per-bit minima
lcw_llr     LLR scaling and clipping, rank-1 and SFBC paths, SFBC pair store
lcw_pack    Layer reorder, output buffer with per-entry tags, AXI4-Stream
==========  ===============================================================

RAMs are instantiated only through ``lcw_ram_1p`` and ``lcw_ram_1r1w``, and
clock gates through ``lcw_clock_gate``.

Schedule
--------

Cycle 0 is the RX handshake. Handshakes fall on a grid of three cycles that
runs freely from reset, so any two admissions are a multiple of three cycles
apart. A flush does not move the grid. The aligner presents the admission record
(``lcw_slot_t``) to the controller in cycle 1. The controller keeps a line of
slot records and gives each unit the record at the cycle its input is due. A
unit's input at offset ``OFS`` is the record, its sideband and the lanes of
phase 0 in cycle ``OFS``, and the lanes of phases 1 and 2 in the two cycles
after. A unit's output appears at the next unit's offset.

=========================  ======  ==========
Point                      Offset  Latency
=========================  ======  ==========
Rotation input             3       10
Top stage input            13      14
Lower stage 1 input        27      12
Lower stage 2 input        39      12
Lower stage 3 input        51      12
Counter-hypothesis input   63      54
LLR input                  117     14
Packer input               131     6
Last beat transferred      137
=========================  ======  ==========

The taps are ``o_tap_rot``, ``o_tap_top``, ``o_tap_low[0..2]``, ``o_tap_chyp``
and ``o_tap_llr``. A unit takes its strobes from its tap and derives its lane
phase from the tap's valid. Nothing global fans out into the datapath.

Candidates travel on 8 lanes over the three phases of a slot, so a slot carries
up to 24. The per-RE sideband (``lcw_sb_t``: rotated vector, R, layer and
modulation per position, group shift, noise weight) is valid in phase 0 only and
each unit registers what it needs. Mode, rank, L vectors and the LLR scale are
read from the job context by the tap's context tag.

Stage timing
------------

Every stage is sized for the 2.5 ns clock at the slow corner. A stage holds at
most one multiply (a 16x16 multiply takes about 1.5 ns) with no adder behind
it, or one add of up to 32 bits, or two levels of compare on values of up to 20
bits. A multiply by a PAM value is a shift-add and may share a stage with one
add. The 27-bit keys of the counter-hypothesis trees are therefore compared one
level per cycle, and no add takes a rounding constant as a third input. We
shift first and then add the last bit shifted out instead, because
``rnd(x, s) = (x >> s) + x[s-1]``. The QR unit's shared multipliers take their
operand selects from registers that are set a cycle ahead, so that only a small
mux stands before each multiply.

Records and admission
---------------------

The aligner sends channel groups to the QR unit in order. The QR unit writes
each group's record (``lcw_rec_t``, four 256-bit words) into the store slot
given by its sequence number modulo 16, and counts the records written in
``o_rec_wr``. The rotation unit loads records in order into its three record
buffers, reading the store through the QR unit's read port
(``i_st_rd_en``/``i_st_rd_addr``, granted by ``o_st_rd_gnt`` in the same cycle
when the QR unit is not writing, data two cycles after a granted request). It
counts loaded records in ``o_rec_loaded`` and released ones in ``o_rec_rd``. The
QR unit takes a new group only when the groups it holds and those written but
not released are fewer than 16.

The aligner admits an RE only when its group's record is loaded, the job's
context is active and ``i_credit_ok`` is set. The slot record carries the
record's sequence number and marks the group's last RE, after which the rotation
unit releases the record. A record that no RE will use is released by
``o_rec_skip``, which reaches the rotation unit in order with the slots.

Contexts and credits
--------------------

The controller copies a committed descriptor into one of eight contexts and
announces it on ``o_alloc_valid``/``o_alloc_ctx``, in commit order. A context
is retired when the packer writes its job's last group into the output buffer.
The controller holds 64 credits, one per output buffer entry. Admission takes
one, and the packer returns one when a group's last beat leaves. After a flush
the credits are reloaded from the packer's free count.

SFBC pairs
----------

The LLR unit holds the even RE of an SFBC pair until the odd RE arrives and
then detects both. Every mode carries the same one-slot delay in the LLR unit,
so the even RE's group leaves in the odd RE's output slot and the odd RE's one
slot later. The LLR unit passes its own copy of the slot record to the packer
with each group.

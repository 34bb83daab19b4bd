Synthesis and timing
====================

We synthesize with the stock OpenROAD-flow-scripts Yosys script for ASAP7 and
time the netlist with OpenSTA at the slow corner (WC) with a 2.5 ns clock.
The design is read by the slang frontend with ``SYNTHESIS`` and
``AGT_ASAP7_MACROS`` defined, synthesized hierarchically (modules above 1,000
NAND2 gates are kept) and mapped with ``SYNTH_ARGS = -noabc``. All runs use one
configuration, ``syn/config.mk``, and one constraint file,
``syn/constraint.sdc``. Every input and output has a 500 ps maximum and 50 ps
minimum delay, and the asynchronous reset is a false path.

Before placement only data pins are timed. The timing step links the netlist
in OpenROAD, builds buffer trees for high fanout with ``repair_design
-pre_placement`` (the flip-flop mapping puts an unbuffered inverter on every
register output, which ABC never sees), switches off recovery and removal
checks on the still unbuffered reset, and reports with OpenSTA. Wires have no
load at this stage.

Running
-------

``make synth`` runs ``syn/run.sh DESIGN BUILD`` for each design below and then
``syn/report.py``, which prints the tables. A run works in
``build/syn_<build>_<design>``, outside the flow's own tree. ``syn/report.py``
fails with the reason when a report, a section or a line is missing or not
understood.

.. code-block:: sh

   syn/run.sh agt_top small
   syn/run.sh agt_strm full
   python3 syn/report.py build/syn_small_agt_top build/syn_full_agt_strm

``RTL_HOME`` points a run at another copy of ``rtl/``. ``ABC_AREA=0`` selects
ABC's speed script, and ``SYN_THROUGH=name=pattern`` adds the worst path
through the matching hierarchical pins to the report. OpenROAD keeps the
netlist's hierarchy for such a run, and a pattern that matches no pin stops
the run before the long reports. A kept module is named after its instance
path (``g_port[2].u_rd``), so a pattern such as ``*u_rd/dm_ready_o*`` finds
it, and a module under 1,000 gates is flattened into its parent and has no
pins of its own.

RAM macros
----------

With ``AGT_ASAP7_MACROS`` defined, ``agt_ram_1r1w`` builds every array over
4,096 bits from the platform's one-read one-write register files
(``agt_ram_1r1w_macro``). The single-port fakeram macros cannot serve a read
and a write in one cycle, so they are not used. One shape is used per array,
the one with the least total macro area, and the array is cut into rows by
address and columns by data bit. A read enables only the addressed row, and
the row index is registered with the read, so the output holds between reads
as in the simulation view. Without the define the wrapper is the behavioural
array used in simulation.

==============================  ============  ==================  ======
Array                           Words x bits  Shape               Macros
==============================  ============  ==================  ======
Scratchpad bank                 7296 x 153    fakeregfile_128x64  171
Read landing buffer (agt_strm)  512 x 512     fakeregfile_128x64  32
Write lane buffer (agt_strm)    64 x 512      fakeregfile_64x64   8
Parameter field, full build     3072 x 36     fakeregfile_128x64  24
Parameter field, small build    1536 x 36     fakeregfile_128x64  12
Descriptor ring, small build    32 x 448      fakeregfile_32x46   10
Twiddle set table, small build  10 x 2268     fakeregfile_32x46   50
Corner-turn bank, small build   16 x 576      fakeregfile_32x46   13
Prefetch table                  16 x 504      fakeregfile_32x46   11
Row buffer, small build         4 x 2304      fakeregfile_32x46   51
==============================  ============  ==================  ======

The macros have no simulation models in the platform, so ``syn/models`` holds
behavioural ones. ``python3 -m pytest syn/models`` runs the macro view against
a Python array for three grids, one per shape, with random reads and writes
that never meet on one address in one cycle. The read data of such a meeting
is the macro's, and the fake Liberty files do not say what it is.

What is synthesized which way
-----------------------------

The small build is meant to be synthesized whole, as ``agt_top``. The full
build is too large for this machine's memory and time in one run, so each unit
is synthesized on its own with its default parameters, which are those of its
instance in ``agt_top``. Where a unit does not finish in the time we give it,
its submodules are synthesized on their own instead. A submodule run uses the
submodule's own default parameters, which can differ from those of its
instance, and it leaves out the logic of the unit around it.

The Barrett multiplier ``agt_mulred`` is synthesized and timed once, as one
lane, and is a black box in every other run. Its lanes are identical, and a
run with all of them (44 lanes in ``agt_ntt`` and ``agt_twid`` of the small
build and 164 in the full one, about 23,500 cells each) does not finish here
in the time we have. Paths into and out of the black boxes are not timed, and
their cells and area are not in the other runs' figures.

================  ===========================================================
Unit (full)       How it was synthesized
================  ===========================================================
agt_alu           whole
agt_cmd           whole
agt_strm          whole, and ``agt_strm_wr_port`` alone before and after the
                  AW change below
agt_perm_auto     whole (``agt_perm_auto_tag`` alone did not finish)
agt_perm          submodule ``agt_perm_lanes``, with the corner-turn networks
                  timed as the ``u_gather`` and ``u_scatter`` groups of
                  ``agt_perm_auto`` (the whole unit was stopped)
agt_bconv         submodules ``agt_bconv_intake``, ``agt_bconv_wbuf`` and
                  ``agt_bconv_recip`` (the whole unit and ``agt_bconv_mac``
                  did not finish, and ``agt_bconv_red`` was stopped)
agt_spad          submodule ``agt_spad_bank`` (the whole unit did not finish)
agt_ntt           submodule ``agt_ntt_addr`` (``agt_ntt_ring``, which holds
                  the butterflies, did not finish, and the whole unit was not
                  run)
agt_top (small)   not run
================  ===========================================================

Results
-------

The figures below were measured with ``syn/run.sh`` and read with
``syn/report.py``. Slack is at the slow corner in picoseconds, area is the
Liberty cell area in square microns with the macros included, and the cells
include the macros. The old arbiter row gives ``agt_param`` before the
``agt_rr_arb`` change described under Limits, and the old AW row gives
``agt_strm_wr_port`` before the change described under the ready path.

=========================  =========  =======  =========================  =====  ==================================  =====================================
Design (build)             Cells      Area     Macros                     Slack  Worst path start                    Worst path end
=========================  =========  =======  =========================  =====  ==================================  =====================================
agt_mulred (one lane)      23,524     3,039    none                       +628   ``a_i[0]``                          ``prod_part_q[0][71]``
agt_param (full)           30,250     36,872   120 x 128x64               +1171  ``acquire_slot_i[0]``               ``g_slot[12].epoch[4]``
agt_param (old arbiter)    34,622     37,393   120 x 128x64               -1749  ``acquire_valid_i``                 ``g_slot[15].epoch[11]``
agt_strm_rd_port (full)    25,153     12,238   32 x 128x64                +211   ``wdrop_blk_i[32]``                 ``dm_ready_o[3]``
agt_csr (full)             68,546     9,253    none                       +1280  ``addr_q[6]``                       ``u_ctx.u_tail_ram`` array
agt_twid (full)            287,094    42,050   none                       +1380  ``job_i[122]``                      ``job_ready_o``
agt_alu (full)             1,328,740  182,480  none                       +1152  ``u_fetch/feed_q[0]``               ``u_fetch`` operand RAM ``rd_data_o``
agt_cmd (full)             213,517    30,395   7 x 128x64                 +452   ``ctx_cfg_i[769]``                  ``u_ring/pick_base_q[0]``
agt_strm (full)            448,119    126,725  128 x 128x64, 415 x 32x46  -30    ``axi_rsp_i[1601]`` (``aw_ready``)  ``g_stream[2].u_load/req_blk_q[34]``
agt_strm (full, AW fix)    486,539    131,211  128 x 128x64, 415 x 32x46  +80    ``job_abort_i[2]``                  ``g_stream[1].u_load/pend_q[100]``
agt_strm_wr_port (full)    16,080     6,081    48 x 32x46                 +1015  ``q_blk_i[39]``                     ``q_hit_o[1]``
agt_strm_wr_port (old AW)  15,991     6,081    48 x 32x46                 +991   ``aw_ready_i``                      ``q_hit_o[0]``
agt_bconv_intake (full)    1,972      292      none                       +1240  ``task_valid_i[1]``                 ``task_ready_o[3]``
agt_bconv_wbuf (full)      2,081      17,027   204 x 32x46                +1698  ``wr_req_ready_i``                  ``g_rows[0].u_row`` macro
agt_bconv_recip (full)     1,089      141      none                       +1394  ``modulus_i[3]``                    ``rem_q[19]``
agt_spad_bank (full)       20,852     49,227   171 x 128x64               +1232  ``wr_data_i[86]``                   ``u_ram`` macro
agt_perm_auto (full)       1,086,992  158,946  408 x 32x46                +1074  ``r_ctx_q``                         ``rd_req_o[251]``
agt_ntt_addr (full)        10,608     1,054    none                       +326   ``group_i[6]``                      ``req_o[718]``
agt_perm_auto_addr (full)  4,768      517      none                       +468   ``log_n_i[0]``                      ``addr_o[337]``
agt_perm_lanes (full)      83,319     8,917    none                       +1072  ``map_i[2]``                        ``blk_o[3065]``
=========================  =========  =======  =========================  =====  ==================================  =====================================

The multiplier lane was mapped with ABC's speed script, the other rows with
its area script. The ``agt_csr``, ``agt_twid`` and ``agt_alu`` rows were timed
in OpenSTA without the buffer trees, and ``agt_twid`` and ``agt_alu`` hold
their multiplier lanes as black boxes. The first ``agt_strm`` row is of the RTL
before the AW change, the second after it.

Each run of the full build took the time and memory below, on a machine shared
with other jobs, where the flow got about 45% of one core. Memory is the
largest resident size of Yosys with ABC, or of the timer. A run that did not
finish was stopped at the time given.

================================  =============================  ============================================  ===========
Design (full)                     Outcome                        Wall time                                     Peak memory
================================  =============================  ============================================  ===========
agt_alu                           finished                       52.6 min synthesis, 9.6 min timing            4.0 GB
agt_cmd                           finished                       22.3 min                                      1.2 GB
agt_strm                          finished, timed twice          35.4 min synthesis, 25.8 and 20.6 min timing  2.9 GB
agt_perm_auto                     finished                       65.5 min synthesis, 47.8 min timing           4.4 GB
agt_perm_auto_tag                 stopped in ABC                 12.0 min                                      0.9 GB
agt_bconv                         stopped in coarse synthesis    26.9 min                                      3.9 GB
agt_bconv_mac                     stopped in coarse synthesis    20.0 min                                      3.7 GB
agt_bconv_red                     stopped by hand                4.2 min                                       0.3 GB
agt_spad                          stopped in ABC, bank 17 of 64  45.0 min                                      3.0 GB
agt_perm                          stopped by hand                4.0 min                                       0.2 GB
agt_perm_lanes                    finished                       15.8 min                                      1.4 GB
agt_ntt_ring                      stopped in ABC                 43.9 min                                      3.0 GB
agt_spad_bank                     finished                       3.5 min                                       0.3 GB
agt_strm_wr_port                  finished                       3.6 min                                       0.3 GB
agt_bconv_intake, wbuf, recip     finished                       1.4 min each                                  0.3 GB
agt_ntt_addr, agt_perm_auto_addr  finished                       2.8 and 2.1 min                               0.4 GB
================================  =============================  ============================================  ===========

Ready path of agt_strm
----------------------

The demand ready path of ``agt_strm`` fails, and it starts one step earlier
than we expected, at the AXI ``aw_ready`` input. In the write engine an AW is
issued when the AW register is empty or accepted, so ``aw_ready`` decides the
issue, and the issue is the write drop (``wdrop_valid_o`` and
``wdrop_blk_o``) that the read engine compares against its slots. The worst
path of the whole ``agt_strm`` run is this one:

=====================================  ========  =======
Segment                                Arrival   Share
=====================================  ========  =======
``axi_rsp_i.aw_ready`` (input delay)   500 ps    500 ps
write engine issue to ``wdrop``        927 ps    427 ps
read engine lookup to ``dm_ready_o``   2,182 ps  1,255 ps
``agt_strm_load`` request counter      2,490 ps  308 ps
=====================================  ========  =======

The setup time is 40 ps, so the slack is -29.5 ps, and 20 endpoints fail, all
of them ``req_blk_q`` bits of ``agt_strm_load`` in streams 1 and 2. The
``g_stream`` groups show that every path into ``agt_strm_load`` that fails
starts at ``aw_ready``. The read engine share agrees with the 1.21 to 1.29 ns
measured in ``agt_strm_rd_port`` alone.

The write engine now issues an AW only into an empty AW register and clears
the register when the address is accepted. ``aw_ready`` then no longer reaches
the issue, the drop or the read engine. The cost is one idle cycle on AW per
address, which the 16 W beats of a burst hide. In ``agt_strm_wr_port`` alone
the latest drop output arrives at 878 ps before the change (from ``aw_ready``)
and at 753 ps after it (from ``job_abort_i``), 125 ps earlier. Added to the
read engine and load shares above, this gives about +95 ps on the path. A new
run of the whole ``agt_strm`` on the RTL with this change and with the second
load and per-port limits of agt_strm_load (``syn/run.sh agt_strm full``, 20
minutes of synthesis and 13 of timing) has no failing endpoint: 486,539 cells,
131,211 um², worst slack +80 ps from ``job_abort_i[2]`` to a
``pend_q`` bit of ``agt_strm_load`` in stream 1. Every ``g_stream`` group is
within +80 to +93 ps, so the load stream's request logic is the tightest part
of the unit.

The named paths of the first ``agt_strm`` timing run (``SYN_THROUGH`` on
``*u_rd/dm_ready_o*`` and ``*u_load/dm_ready_i*``) did not come out, because
OpenROAD had flattened the netlist and the patterns matched no pin. With the
hierarchy kept, a second timing run of the same netlist found 16 pins for each
pattern, and the worst path through either set is the one above, at the same
-29.5 ps.

Misses
------

Paths with negative slack that are not fixed, and runs that give no figure:

=================================  ====================  =====================================================
Path or run                        Figure                Cause
=================================  ====================  =====================================================
``aw_ready`` to ``agt_strm_load``  -30 ps, 20 endpoints  AW issue waited on ``aw_ready`` (fixed, see above)
``agt_bconv``, ``agt_bconv_mac``   no figure             1,024 inline 18 x 18 multipliers in ``agt_bconv_mac``
``agt_bconv_red``                  no figure             inline digit multipliers as in ``agt_bconv_mac``
``agt_spad``                       no figure             ABC maps each of the 64 banks apart
``agt_perm``                       no figure             stopped for the submodule runs
``agt_ntt``, ``agt_ntt_ring``      no figure             ABC of 128 butterfly lanes in one flat module
``agt_top`` (small)                no figure             not run in the time we had
=================================  ====================  =====================================================

Limits
------

The round-robin arbiter ``agt_rr_arb`` scanned its requests in a loop from
the pointer, which mapped to a chain as long as the number of requesters. In
``agt_param`` its 16-way commit arbiter made 312 endpoints fail by up to 1.75 ns.
The arbiter now masks the requests below the pointer and takes the lowest set
bit with one add. Yosys proved the two versions equivalent by induction for 1,
3, 5 and 16 requesters, and the 64-requester proof did not finish in five
minutes.

Several arrays over 4,096 bits are not behind ``agt_ram_1r1w`` and stay in
flip-flops: the twiddle set FIFO in ``agt_twid`` (``u_sets``, 12 x 2268 in the
small build and 4 x 9180 in the full one), the two-entry output FIFOs of
``agt_perm`` (``u_gout`` and ``u_sout``) and the pipeline arrays of the
multiplier. ``SYNTH_MEMORY_MAX_BITS`` is raised to 65,536 so that they pass the
flow's check, and ``syn/report.py`` lists each of them per run.

The timing is before placement, with ideal clocks and no wire load, and with
ABC's area script, whose paths are slower than those of its speed script. A
design with black boxes is timed in OpenSTA alone, because OpenROAD links only
cells with a LEF view, so its high-fanout nets have no buffer trees, and a
stage of more than a nanosecond on such a path is that and not logic depth.

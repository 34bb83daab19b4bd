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
through the matching hierarchical pins to the report.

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

The small build is synthesized whole, as ``agt_top``. The full build is too
large for this machine's memory and time in one run, so each unit is
synthesized on its own with its default parameters, which are those of its
instance in ``agt_top``. The Barrett multiplier ``agt_mulred`` is synthesized
and timed once, as one lane, and is a black box in every other run. Its lanes
are identical, and a run with all of them (44 lanes in ``agt_ntt`` and
``agt_twid`` of the small build and 164 in the full one, about 23,500 cells
each) does not finish here in the time we have. Paths into and out of the
black boxes are not timed, and their cells and area are not in the other
runs' figures.

Results
-------

The figures below were measured with ``syn/run.sh`` and read with
``syn/report.py``. Slack is at the slow corner in picoseconds, area is the
Liberty cell area in square microns with the macros included, and the cells
include the macros. The old arbiter row gives ``agt_param`` before the
``agt_rr_arb`` change described under Limits.

=======================  =======  ======  ============  =====  =====================  ==========================
Design (build)           Cells    Area    Macros        Slack  Worst path start       Worst path end
=======================  =======  ======  ============  =====  =====================  ==========================
agt_mulred (one lane)    23,524   3,039   none          +628   ``a_i[0]``             ``prod_part_q[0][71]``
agt_param (full)         30,250   36,872  120 x 128x64  +1171  ``acquire_slot_i[0]``  ``g_slot[12].epoch[4]``
agt_param (old arbiter)  34,622   37,393  120 x 128x64  -1749  ``acquire_valid_i``    ``g_slot[15].epoch[11]``
agt_strm_rd_port (full)  25,153   12,238  32 x 128x64   +211   ``wdrop_blk_i[32]``    ``dm_ready_o[3]``
agt_csr (full)           68,546   9,253   none          +1280  ``addr_q[6]``          ``u_ctx.u_tail_ram`` array
agt_twid (full)          287,094  42,050  none          +1380  ``job_i[122]``         ``job_ready_o``
=======================  =======  ======  ============  =====  =====================  ==========================

The multiplier lane was mapped with ABC's speed script, the other rows with
its area script. The ``agt_csr`` and ``agt_twid`` rows were timed in OpenSTA
without the buffer trees, and ``agt_twid`` holds its multiplier lanes as black
boxes. The runs of ``agt_top`` (small build) and of ``agt_ntt``,
``agt_perm``, ``agt_perm_auto``, ``agt_alu``, ``agt_bconv``, ``agt_strm``,
``agt_cmd`` and ``agt_spad`` (full build) had not finished when this table was
written, so they have no figures here.

In ``agt_strm_rd_port`` the demand ready ``dm_ready_o`` settles 1.21 ns after
the clock when it starts at a register (``al_req_q``, through the drop compare,
the lookup decision, ``lk_load`` and the grant) and 1.29 ns after
``wdrop_blk_i``. The rest of a full register-to-register path lies in
``agt_strm_load`` and in the write engine that drives ``wdrop_blk_i``.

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

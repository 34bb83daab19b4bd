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
pins of its own. ``SYN_BLACK_BOXES`` adds module name patterns to the black
boxes of a run. ``syn/config.mk`` sets it for ``agt_ntt_ring``
(``agt_ntt_bfly*``), for ``agt_spad`` (``agt_spad_bank*``) and for
``agt_bconv`` (``agt_bconv_mac*`` and ``agt_bconv_red*``). Make expands a
``$`` in the variable, so a unit below ``agt_top`` is named with ``?`` in
its place, as in the run with every unit boxed:

.. code-block:: sh

   units="csr param cmd strm spad ntt twid perm alu perm_auto bconv"
   SYN_BLACK_BOXES="$(printf 'agt_%s?agt_top* ' $units)" syn/run.sh agt_top small

ABC has run out of memory on this machine when large runs shared it, so
``make synth`` starts every run under an address-space cap of 7 GB
(``SYNTH_MEMORY_CAP``), and a run that needs more fails on its own. A single
run is started the same way:

.. code-block:: sh

   prlimit --as=7000000000 syn/run.sh agt_bconv_mac small > build/mac.log 2>&1 &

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
Lane table (agt_twid), full     32 x 1152     fakeregfile_32x46   26
Lane table (agt_twid), small    32 x 396      fakeregfile_32x46   9
Corner-turn bank, small build   16 x 576      fakeregfile_32x46   13
Prefetch table                  16 x 504      fakeregfile_32x46   11
Row buffer, small build         4 x 2304      fakeregfile_32x46   51
Twiddle set FIFO, full build    4 x 9180      fakeregfile_32x46   200
Twiddle set FIFO, small build   12 x 2268     fakeregfile_32x46   50
Gather output FIFO, full build  3 x 9226      fakeregfile_32x46   201
Scatter output FIFO, full       3 x 9216      fakeregfile_32x46   201
Gather output FIFO, small       3 x 2314      fakeregfile_32x46   51
Scatter output FIFO, small      3 x 2304      fakeregfile_32x46   51
ALU operand RAM, full build     4 x 1152      fakeregfile_32x46   26
ALU result RAM, full build      6 x 1152      fakeregfile_32x46   26
==============================  ============  ==================  ======

The ALU has 24 operand RAMs (three operands of eight chunks) and eight result
RAMs, 832 macros in all. In the small build its chunk RAMs of 288 bits a word
stay in flip-flops. The FIFOs of ``agt_twid`` and ``agt_perm`` are
``agt_ram_fifo``, a FIFO whose entries wait in ``agt_ram_1r1w`` and whose
head is read ahead into the RAM's output register. An entry shows two cycles
after its push instead of one, so the output FIFOs of ``agt_perm`` have three
entries where the register FIFOs had two. The count includes the head, so a
push never writes the address that is being read.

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

The Barrett multiplier ``agt_mulred`` and the digit product
``agt_bconv_prod`` are synthesized and timed once, as one lane each and with
ABC's speed script, and are black boxes in every other run. Their lanes are
identical, and a run with all of them (44 Barrett lanes in ``agt_ntt`` and
``agt_twid`` of the small build and 164 in the full one, about 23,500 cells
each) does not finish here in the time we have. ``agt_bconv_prod`` is one
registered 18 x 18 product. ``agt_bconv_mac`` builds each 36 x 36 product from
four of them and ``agt_bconv_red`` uses twelve per position, 1,024 and 768 in
the full build, with the same register stages as the inline products they
replace.

For timing, each black box is replaced by a register shell written by
``syn/shell.py``: one library flip-flop on ``clk_i`` drives each output bit,
and one ends each data input bit. Every lane registers its outputs, so the
paths out of a box start as they do in the real lane, and a path into a box
is timed up to its boundary. The logic inside a lane is timed only in the
lane's own run. The shells hold library cells only, so OpenROAD links every
netlist and builds its buffer trees.

================  ===========================================================
Unit (full)       How it was synthesized
================  ===========================================================
agt_alu           whole before and after the pull ports, and ``agt_alu_fetch``
                  alone after them
agt_cmd           whole, before and after the pass streams
agt_strm          whole, and ``agt_strm_wr_port`` alone before and after the
                  AW change below, and whole again with the read pass streams
                  and after their timing changes
agt_perm_auto     whole (``agt_perm_auto_tag`` alone did not finish)
agt_perm          whole in both builds, and the submodule ``agt_perm_lanes``
agt_bconv         whole, with ``agt_bconv_mac`` and ``agt_bconv_red`` boxed,
                  ``agt_bconv_red`` and ``agt_bconv_mac`` alone in both
                  builds, and the lane ``agt_bconv_prod``. The submodules
                  ``agt_bconv_intake``, ``agt_bconv_wbuf`` and
                  ``agt_bconv_recip`` were also run alone.
agt_spad          whole with its banks boxed, in both builds, and the
                  submodule ``agt_spad_bank``
agt_ntt           whole with its butterfly lanes boxed, in both builds,
                  ``agt_ntt_ring`` in the same way, the lane ``agt_ntt_bfly``
                  alone, and the submodule ``agt_ntt_addr``
agt_top (full)    its own logic with its eleven units boxed
agt_top (small)   whole, which did not finish in two attempts (see Misses),
                  and its own logic with its eleven units boxed
================  ===========================================================

Results
-------

The figures below were measured with ``syn/run.sh`` and read with
``syn/report.py``, and every run in the Makefile's ``SYNTH_RUNS`` is repeated
by ``make synth``. The ``agt_top`` row with its units boxed is run by hand, as
shown under Running, and so are the rows of ``agt_alu_fetch`` and of the
small ``agt_ntt``, ``agt_perm`` and ``agt_twid`` (``syn/run.sh agt_ntt
small``). Slack is at the slow corner in picoseconds, area is the
Liberty cell area in square microns with the macros included, and the cells
include the macros but not the black boxes. The way a unit was done is
explained in the section above, and a boxed lane's own figures are in its
one-lane row. The old arbiter row gives ``agt_param`` before the
``agt_rr_arb`` change described under Limits, and the old AW row gives
``agt_strm_wr_port`` before the change described under the ready path. Wall
time covers synthesis and timing.

=========================  =======================================  =========  =======  =========================  =====  ========================================================  ============
Unit (build)               Way done                                 Cells      Area     Macros                     Slack  Worst path                                                Wall time
=========================  =======================================  =========  =======  =========================  =====  ========================================================  ============
agt_mulred (one lane)      alone                                    23,524     3,039    none                       +628   ``a_i[0]`` to ``prod_part_q[0][71]``                      not recorded
agt_param (full)           whole                                    30,250     36,872   120 x 128x64               +1171  ``acquire_slot_i[0]`` to ``g_slot[12].epoch[4]``          not recorded
agt_param (old arbiter)    whole                                    34,622     37,393   120 x 128x64               -1749  ``acquire_valid_i`` to ``g_slot[15].epoch[11]``           not recorded
agt_strm_rd_port (full)    submodule                                25,153     12,238   32 x 128x64                +211   ``wdrop_blk_i[32]`` to ``dm_ready_o[3]``                  not recorded
agt_csr (full)             whole                                    68,546     9,253    none                       +1280  ``addr_q[6]`` to the ``u_ctx.u_tail_ram`` array           not recorded
agt_twid (full)            whole, Barrett lanes boxed               287,094    42,050   none                       +1380  ``job_i[122]`` to ``job_ready_o``                         not recorded
agt_alu (full)             whole before pull ports, lanes boxed     1,328,740  182,480  none                       +1152  ``u_fetch/feed_q[0]`` to the ``u_fetch`` operand RAM      62.2 min
agt_alu (full)             whole with pull ports, lanes boxed       1,369,655  187,610  none                       +1072  ``u_fetch/arith_o[195]`` to ``u_lanes/sum1_q[908]``       34.2 min
agt_cmd (full)             whole                                    213,517    30,395   7 x 128x64                 +452   ``ctx_cfg_i[769]`` to ``u_ring/pick_base_q[0]``           22.3 min
agt_cmd (full, passes)     whole, pass streams                      377,701    50,787   7 x 128x64                 +480   ``ctx_cfg_i[769]`` to ``u_ring/pick_base_q[0]``           21.0 min
agt_alu_fetch (full)       submodule, with the pull ports           826,605    116,505  none                       +1332  ``head_q[0]`` to ``row_o[23]``                            21.0 min
agt_strm (full)            whole                                    448,119    126,725  128 x 128x64, 415 x 32x46  -30    ``aw_ready`` to ``g_stream[2].u_load/req_blk_q[34]``      61.2 min
agt_strm (full, AW fix)    whole                                    486,539    131,211  128 x 128x64, 415 x 32x46  +80    ``job_abort_i[2]`` to ``g_stream[1].u_load/pend_q[100]``  33 min
agt_strm (full, streams)   whole, read pass streams                 981,444    191,179  128 x 128x64, 415 x 32x46  -1197  ``axi_rsp_i[2128]`` to ``u_wstream/acked_q[253]``         73.3 min
agt_strm (full, budget)    whole, after the timing changes          991,384    192,171  128 x 128x64, 415 x 32x46  +11    ``u_wr/wt_valid_q[4]`` to ``u_load/have_q[88]``           144.2 min
agt_strm_wr_port (full)    submodule                                16,080     6,081    48 x 32x46                 +1015  ``q_blk_i[39]`` to ``q_hit_o[1]``                         3.6 min
agt_strm_wr_port (old AW)  submodule                                15,991     6,081    48 x 32x46                 +991   ``aw_ready_i`` to ``q_hit_o[0]``                          not recorded
agt_bconv_intake (full)    submodule                                1,972      292      none                       +1240  ``task_valid_i[1]`` to ``task_ready_o[3]``                1.4 min
agt_bconv_wbuf (full)      submodule                                2,081      17,027   204 x 32x46                +1698  ``wr_req_ready_i`` to a ``g_rows[0].u_row`` macro         1.4 min
agt_bconv_recip (full)     submodule                                1,089      141      none                       +1394  ``modulus_i[3]`` to ``rem_q[19]``                         1.4 min
agt_spad_bank (full)       submodule                                20,852     49,227   171 x 128x64               +1232  ``wr_data_i[86]`` to the ``u_ram`` macros                 3.5 min
agt_perm_auto (full)       whole                                    1,086,992  158,946  408 x 32x46                +1074  ``r_ctx_q`` to ``rd_req_o[251]``                          113.3 min
agt_ntt_addr (full)        submodule                                10,608     1,054    none                       +326   ``group_i[6]`` to ``req_o[718]``                          2.8 min
agt_perm_auto_addr (full)  submodule                                4,768      517      none                       +468   ``log_n_i[0]`` to ``addr_o[337]``                         2.1 min
agt_perm_lanes (full)      submodule                                83,319     8,917    none                       +1072  ``map_i[2]`` to ``blk_o[3065]``                           15.8 min
agt_bconv_prod (one lane)  alone, speed script                      1,975      244      none                       +877   ``b_i[4]`` to ``prod_o[33]``                              1.5 min
agt_ntt_bfly (one lane)    alone, speed script, Barrett lane boxed  3,783      558      none                       +594   ``b_i[0]`` to ``pre_diff_q[4]``                           1.5 min
agt_ntt_ring (full)        whole, butterfly lanes boxed             110,721    26,311   200 x 32x46                +677   ``blk_info_i[6]`` to ``set_ready_o``                      43.0 min
agt_bconv_mac (small)      submodule, products boxed                198,874    41,982   221 x 32x46                +1533  ``drain_out_q[1]`` to ``drain_sums_o[1227]``              6.9 min
agt_bconv_mac (full)       submodule, products boxed                794,661    166,130  871 x 32x46                +1475  ``drain_out_q[0]`` to ``drain_sums_o[2223]``              41.3 min
agt_bconv_red (small)      submodule, products boxed                88,383     11,682   none                       +1747  ``const_q[0]`` to ``shifted_q[531]``                      4.4 min
agt_bconv_red (full)       submodule, products boxed                363,328    46,818   none                       +1676  ``const_q[680]`` to ``coefs_o[250]``                      14.4 min
agt_bconv (full)           whole, MAC array and reduction boxed     144,746    52,632   408 x 32x46                +1244  ``task_valid_i[1]`` to ``task_ready_o[2]``                10.5 min
agt_spad (small)           whole, banks boxed                       68,838     8,586    none (in the banks)        +972   ``wr_req_valid_i[1]`` to ``wr_req_ready_o[1]``            2.3 min
agt_spad (full)            whole, banks boxed                       352,210    42,084   none (in the banks)        +834   ``wr_req_valid_i[1]`` to ``wr1_data_q[0]``                43.3 min
agt_top (small)            own logic, units boxed                   16         1        none (in the units)        +1941  ``u_csr`` shell to ``apb_rsp_o[0]``                       0.6 min
agt_ntt (small)            whole, butterfly lanes boxed             36,677     7,722    50 x 32x46                 +466   ``rd_q[14]`` to ``cmd_o[81]``                             2.6 min
agt_perm (small)           whole                                    144,379    24,932   104 x 32x46                +1368  ``whdr_valid_i`` to ``slot_free_o``                       5.1 min
agt_twid (small)           whole, Barrett lanes boxed               180,365    27,265   9 x 32x46                  +853   ``gen_slot_q[0]`` to ``g_lane[10]`` operand               25.5 min
agt_ntt (full)             whole, butterfly lanes boxed             135,189    28,830   200 x 32x46                +477   ``u_pass_queue.rd_ptr_q[0]`` to ``whdr_o[548]``           46.8 min
agt_top (full)             own logic, units boxed                   16         1        none (in the units)        +1941  ``u_csr`` shell to ``apb_rsp_o[0]``                       2.8 min
agt_perm (full)            whole                                    421,188    109,948  810 x 32x46                +1308  ``whdr_valid_i`` to ``slot_free_o``                       20.3 min
agt_twid (full, RAM FIFO)  whole, Barrett lanes boxed               186,096    39,564   200 x 32x46                +1276  ``job_i[86]`` to ``u_derive/lane_table_o[13782]``         5.5 min
agt_alu (full, RAM rows)   whole, row buffers in RAM, lanes boxed   330,472    104,888  832 x 32x46                +1054  ``u_fetch/arith_o[190]`` to ``u_lanes/sum1_q[923]``       10.0 min
=========================  =======================================  =========  =======  =========================  =====  ========================================================  ============

The one-lane rows were mapped with ABC's speed script, the other rows with its
area script. The ``agt_csr``, ``agt_twid`` and ``agt_alu`` rows were timed in
OpenSTA without the buffer trees, the other rows in OpenROAD with them. The
first ``agt_strm`` row is of the RTL before the AW change, the second after
it, the third of the RTL with the read pass streams and the fourth after their
timing changes (see Read pass streams of agt_strm). The second ``agt_cmd`` row
is of the RTL that opens and retires pass streams in ``agt_ksw_pass`` and
merges the sequencers' openings and discards in ``agt_hold_mux``. Its
``agt_ksw_pass`` and ``agt_hold_mux`` instances have +615 ps or more. The ring
row leaves out its 128 butterfly lanes, one ``agt_ntt_bfly`` of 128 lanes with
its Barrett lanes, which are timed in the two one-lane rows. Its first timing,
in OpenSTA alone, gave -37.9 ns on the phase counter's unbuffered fanout to
the lanes, and the timing with buffer trees has no failing endpoint.

The small ``agt_ntt`` and ``agt_perm`` rows are of the RTL before the set
FIFO and the output FIFOs moved into RAM (see RAM macros). The small
``agt_ntt`` run boxes the butterfly lanes as the ring run does, and its
ring keeps the twiddle sets in 50 register-file macros. Its worst path, at
+466 ps, starts at the read pass register (``rd_q``), which carries the
limb's fields with the pass, and runs through the pass decode and the read
address generator to the ``cmd_o`` port, whose budget is 500 ps. The run
before the four limb contexts had +468 ps on the same path from the pass's
context register.

The ``agt_ntt`` and ``agt_twid`` rows of the small build are of the RTL with
four limb contexts. ``agt_twid`` keeps the lane tables of its four slots in
9 register-file macros. Its worst path, at +853 ps against +1263 ps with two
contexts, is control logic: it runs from the generator's slot through the
pass decode, the check whether the current chunk leaves the top product lane
free, and the derivation's issue chain to the operand of that lane, which
the small build's derivation borrows. No multiply or wide add was added to
any stage. The full-build ``agt_twid`` and ``agt_ntt_ring`` rows are of the
RTL with two contexts and were not run again, and the memory of the two new
runs was not recorded. The full ``agt_twid`` row with its set FIFO in RAM is
also of the two-context RTL, and the full ``agt_ntt`` row of the RTL before
the four limb contexts. The ``agt_twid`` run took longer than before because
it ran on one core beside other jobs. ``agt_perm`` holds its corner-turn banks in
104 register-file macros and its two output FIFOs in flip-flops, and no
path has less than +1368 ps.

``agt_alu_fetch`` was first run alone with its pull ports. Of its 826,605 cells,
716,064 are its 48 operand buffer arrays, which were then split into halves
of at most 4,096 bits and so built from flip-flops by ``agt_ram_1r1w``. They
are now 24 RAMs of macros (see RAM macros). The whole ``agt_alu`` with its
row buffers in RAM has 330,472 cells and 104,888 um² against 1,369,655 cells
and 187,610 um² before, and its worst path, +1054 ps, is again the one from
the fetch's registered operands into the lanes. The paths from a pulled vector's
valid (``vector_valid_i``) into the operand buffers have +1352 ps or more,
and the worst path, +1332 ps, runs from the feeder's head pointer to the row
output ``row_o``.
The whole ``agt_alu`` was then run again with the pull ports
(``syn/run.sh agt_alu full``, on one core beside other jobs). Its worst path,
+1072 ps, runs from the fetch's registered operands into the first adder of
the lanes, and the pull port inputs have +1080 ps or more.

The whole ``agt_ntt`` of the full build boxes its butterfly lanes as the ring
run does. Its worst path, at +477 ps, starts at the head of the pass queue
(``u_pass_queue``) and runs through the pass decode and the write address
generator to the write header port ``whdr_o``, whose budget is 500 ps. Into
the ring's lane shells the worst path has +902 ps, and the unit's own
registers have +1175 ps or more. In ``agt_ntt_addr`` alone the address
generator's output had +326 ps, because there its inputs came from ports with
500 ps of budget instead of from registers. The full ``agt_top`` with its
units boxed maps to the same 16 cells as the small one, and every path
between the unit shells has +1941 ps or more. With its set FIFO in 200
register-file macros, the full ``agt_twid`` has 186,096 cells and 39,564 um²
against 287,094 cells and 42,050 um² with the FIFO in flip-flops (the first
``agt_twid`` row). Its worst path, +1276 ps, runs from the job port into the
lane table of ``agt_twid_derive``.

The small ``agt_bconv_mac`` and ``agt_bconv_red`` rows have 16 positions per
output instead of 64 and the same four chunks per row. Every lane, and every
RAM read path, is therefore the same as in the full build, and only the
shared operands (the factors and the reduction constants) drive a quarter of
the load. In the small run the accumulate stage, a read of the running sums
from the ``u_acc`` macros and a 78-bit add into ``sum_q``, arrives at 664 ps,
of which 218 ps is the macro, and has a slack of +1812 ps. In the full run
the latest path into ``sum_q`` starts at the first flag of the operation
(``op_q[4].first``), which selects zero or the RAM read for all 256 sums, and
arrives at 829 ps (+1647 ps). The worst path of both runs is the drain read,
from the registered output select through the final-sum multiplexer to the
port. The
worst path of the small ``agt_bconv_red`` is the shift of each sum by the
modulus bit length, and in the full run it is the last subtraction of the
modulus, 71 ps slower.

Each run took the time and memory below, on a machine shared with other jobs,
where the flow got about 45% of one core. Memory is the largest resident size
of Yosys with ABC, or of the timer. A run that did not finish was stopped at
the time given. The runs from ``agt_bconv_prod`` down are of the RTL with the
digit products. The last ten were run one at a time under the 7 GB cap.
Yosys got about one core in each of the first six, and 71% to 96% of one
core in the next three, which ran while other jobs loaded the machine. The
runs from the read pass streams of ``agt_strm`` down were pinned to one
core and ran one at a time, except the last two. The whole ``agt_strm`` shared
its core with the unit benches and with the ``agt_strm_share`` run. The runs
from the full ``agt_ntt`` down ran one synthesis at a time on a machine with
a load of 20 to 35 on eight cores, where Yosys and OpenROAD got 15% to 40%
of one core.

================================  ============================================  ============================================  ===========
Design (full unless named)        Outcome                                       Wall time                                     Peak memory
================================  ============================================  ============================================  ===========
agt_alu                           finished                                      52.6 min synthesis, 9.6 min timing            4.0 GB
agt_alu, pull ports               finished, under a 7 GB cap                    20.5 min synthesis, 13.7 min timing           4.0 GB
agt_cmd                           finished                                      22.3 min                                      1.2 GB
agt_strm                          finished, timed twice                         35.4 min synthesis, 25.8 and 20.6 min timing  2.9 GB
agt_perm_auto                     finished                                      65.5 min synthesis, 47.8 min timing           4.4 GB
agt_perm_auto_tag                 stopped in ABC                                12.0 min                                      0.9 GB
agt_bconv                         stopped in coarse synthesis                   26.9 min                                      3.9 GB
agt_bconv_mac                     stopped in coarse synthesis                   20.0 min                                      3.7 GB
agt_bconv_red                     stopped by hand                               4.2 min                                       0.3 GB
agt_spad                          stopped in ABC, bank 17 of 64                 45.0 min                                      3.0 GB
agt_perm                          stopped by hand                               4.0 min                                       0.2 GB
agt_perm_lanes                    finished                                      15.8 min                                      1.4 GB
agt_ntt_ring                      stopped in ABC                                43.9 min                                      3.0 GB
agt_spad_bank                     finished                                      3.5 min                                       0.3 GB
agt_strm_wr_port                  finished                                      3.6 min                                       0.3 GB
agt_bconv_intake, wbuf, recip     finished                                      1.4 min each                                  0.3 GB
agt_ntt_addr, agt_perm_auto_addr  finished                                      2.8 and 2.1 min                               0.4 GB
agt_bconv_prod                    finished                                      1.1 min synthesis, 0.4 min timing             0.2 GB
agt_ntt_bfly                      finished                                      1.1 min synthesis, 0.4 min timing             0.2 GB
agt_ntt_ring, lanes boxed         finished, timed twice                         6.2 min synthesis, 10.1 and 36.8 min timing   1.8 GB
agt_bconv, unpacked arrays        stopped by hand in coarse synthesis           20.2 min                                      not recorded
agt_bconv_red, unpacked arrays    stopped by hand in coarse synthesis           7 min                                         not recorded
agt_bconv, products boxed         stopped at its limit in ABC of ``u_mac``      48 min                                        3.7 GB
agt_bconv_red, products boxed     ABC killed by the system                      12.3 min                                      5.2 GB
agt_spad, banks boxed             ABC killed by the system on the top module    19.2 min                                      7.2 GB
agt_top (small)                   stopped at its 90 min limit in ABC            90.0 min                                      3.5 GB
agt_bconv_mac, products boxed     stopped in ABC, for the small-build run       9.8 min (3 min in ABC)                        2.7 GB
agt_bconv_mac (small)             finished                                      4.5 min synthesis, 2.5 min timing             1.4 GB
agt_bconv_mac, products boxed     finished, under a 7 GB cap                    27.1 min synthesis (20 in ABC), 14.1 min      5.6 GB
                                                                                timing
agt_bconv_red (small)             finished                                      3.0 min synthesis, 1.5 min timing             1.2 GB
agt_bconv_red, products boxed     finished, under a 7 GB cap                    10.2 min synthesis, 4.2 min timing            5.2 GB
agt_bconv, mac and red boxed      finished                                      4.3 min synthesis, 6.2 min timing             1.2 GB
agt_spad (small), banks boxed     finished                                      1.5 min synthesis, 1.9 min timing             1.3 GB
agt_spad, rotation                finished, under a 7 GB cap                    9.9 min synthesis, 32.9 min timing            1.8 GB
agt_spad (small), rotation        finished, under a 7 GB cap                    1.1 min synthesis, 1.1 min timing             0.5 GB
agt_top (small), units boxed      finished, under a 7 GB cap                    0.5 min synthesis, 0.5 min timing             0.6 GB
agt_strm, read pass streams       finished, under a 7 GB cap                    53.7 min synthesis, 19.1 min timing           5.1 GB
agt_strm_share, room per raise    finished, under a 7 GB cap                    0.8 min synthesis, 0.7 min timing             0.2 GB
agt_strm, timing changes          finished, under a 7 GB cap                    130.8 min synthesis (35.5 in ABC), 13.4 min   5.4 GB
                                                                                timing
agt_cmd, pass streams             finished, under a 7 GB cap                    15.6 min synthesis, 5.4 min timing            1.8 GB
agt_alu_fetch, pull ports         finished, under a 7 GB cap                    9.0 min synthesis, 12.0 min timing            3.5 GB
agt_ntt (small), lanes boxed      finished, under a 7 GB cap                    1.5 min synthesis, 1.1 min timing             0.5 GB
agt_perm (small)                  finished, under a 7 GB cap                    3.2 min synthesis, 1.9 min timing             0.6 GB
agt_twid (small)                  finished, under a 7 GB cap                    5.5 min synthesis, 2.0 min timing             1.0 GB
agt_ntt, lanes boxed              finished, under a 7 GB cap                    2.2 min synthesis, 44.6 min timing            1.7 GB
agt_top, units boxed              finished, under a 7 GB cap                    1.6 min synthesis, 1.2 min timing             1.7 GB
agt_perm                          finished, under a 7 GB cap                    11.5 min synthesis, 8.7 min timing            2.3 GB
agt_twid, set FIFO in RAM         finished, under a 7 GB cap                    3.7 min synthesis, 1.8 min timing             1.9 GB
agt_alu, row buffers in RAM       finished, under a 7 GB cap                    6.6 min synthesis, 3.4 min timing             4.0 GB
================================  ============================================  ============================================  ===========

Scratchpad rotation
-------------------

The first runs of the full ``agt_spad`` did not finish. ABC was killed on the
top module with Yosys at 7.2 GB, because each of its 64 read lanes and 64
write banks selected one 144-bit word of 64 by its own index, a 64-way
multiplexer per bit and about 16 times the multiplexer logic of the small
build. Both directions are now one barrel rotation of the whole vector by
``rot`` (``agt_spad_rotate``), six levels of two-way multiplexers whose
selects are shared by all 9,216 bits, with the same cycles at the ports as
before (see the Scratchpad document). Hierarchical synthesis keeps each
rotation as a module of its own, 141,312 cells and about 15,000 um² each,
and the full unit went through synthesis in 9.9 minutes at 1.1 GB.

The full unit has no failing endpoint. Its worst path, at +834 ps, is the
write in its handshake cycle. The grant from ``wr_req_valid_i`` selects the
client's request, whose ``rot`` then drives the six levels into
``wr1_data_q``. The grant drives the selects of about 10,000 request bits
and each bit of ``rot`` those of 9,216 multiplexers. Their buffer trees take
about 800 ps of the 1,656 ps arrival, and the six levels about 210 ps. Neither direction needs a further
pipeline stage, so ``SPAD_RD_LATENCY`` stays 4. The timing took 33 minutes,
most of it in OpenSTA seeding the arrivals of the unit's 20,000 input ports.

In the small build each rotation has 25,088 cells, and the unit grew from
6,882 to 8,586 um² (64,098 to 68,838 cells) against the per-lane select,
which ABC had mapped into fewer cells at 16 banks. Its worst path, the
ready output, went from +1130 to +972 ps.

Full build total
----------------

No run holds the whole full build, so we give its total as the sum of the
unit runs in the Results table and of ``agt_top``'s own logic. A black box is
counted as many times as it is instantiated, each time with the figures of
its own run. The Barrett multiplier lanes are 128 in ``agt_ntt``, 36 in
``agt_twid`` and 64 in ``agt_alu``, and the digit products are 1,024 in
``agt_bconv_mac`` and 768 in ``agt_bconv_red``. Every unit is counted whole
or, for ``agt_bconv``, by its whole run with its two arrays boxed and their
own runs. The slack is the lowest of the unit's rows.

==============  ===============================================  ==========  =========  ============================  =====
Unit            Runs counted                                     Cells       Area       Macros                        Slack
==============  ===============================================  ==========  =========  ============================  =====
agt_top         own logic, units boxed                           16          1          none                          +1941
agt_csr         whole                                            68,546      9,253      none                          +1280
agt_param       whole                                            30,250      36,872     120 x 128x64                  +1171
agt_cmd         whole, with the pass streams                     377,701     50,787     7 x 128x64                    +480
agt_strm        whole, after the timing changes                  991,384     192,171    128 x 128x64, 415 x 32x46     +11
agt_spad        whole with banks boxed, 64 banks                 1,686,738   3,192,612  10,944 x 128x64               +834
agt_ntt         whole, 128 butterfly and Barrett lanes           3,630,485   489,246    200 x 32x46                   +477
agt_twid        whole, 36 Barrett lanes                          1,032,960   148,968    200 x 32x46                   +628
agt_perm        whole                                            421,188     109,948    810 x 32x46                   +1308
agt_alu         whole, row buffers in RAM, 64 Barrett lanes      1,836,008   299,384    832 x 32x46                   +628
agt_perm_auto   whole                                            1,086,992   158,946    408 x 32x46                   +1074
agt_bconv       whole, MAC array, reduction, 1,792 products      4,841,935   702,828    1,279 x 32x46                 +877
Total                                                            16,004,203  5,391,016  11,199 x 128x64,
                                                                                        4,144 x 32x46
==============  ===============================================  ==========  =========  ============================  =====

Most of the area, 3.19 of the 5.39 mm², is the scratchpad's 64 banks with
their 10,944 register-file macros. The Barrett lanes, 228 of them at 23,524
cells each, are a third of the cells. Every unit has positive slack before
placement, and the tightest are ``agt_strm`` at +11 ps (see Read pass streams
of agt_strm), ``agt_ntt`` at +477 ps and ``agt_cmd`` at +480 ps. The
``agt_alu`` row is the whole unit with its row buffers in RAM, at +1054 ps
with its lanes boxed and +628 ps in the Barrett lane itself. The full ``agt_perm`` has
810 macros, 408 for its corner-turn banks and 402 for its two output FIFOs,
and its worst path, +1308 ps, runs from the ``whdr_valid_i`` port to the
``slot_free_o`` port against both 500 ps budgets.

Small build whole
-----------------

The small build's ``agt_top`` goes through synthesis whole, with only the
Barrett lanes and the digit products boxed as in every run (``syn/run.sh
agt_top small``). The last run, on the RTL before the move of
``agt_perm_auto``'s output FIFO (see Limits), took 77.1 minutes of wall time
on a machine with a load of 10 to 16, 46 CPU minutes and 5.0 GB at most,
and ABC spent 27 minutes of it. The run before it, on the RTL before the
four limb contexts, had 2,433,061 cells and 1,136,646 um² with 703
register-file macros of 32 x 46. The macros of each unit are read from the
first run's statistics, and the last run has 9 more of 32 x 46, the lane
tables of ``agt_twid``.

==============  ========================================================
Unit            Macros
==============  ========================================================
agt_spad        2,736 x 128x64
agt_param       60 x 128x64
agt_strm        32 x 128x64, 8 x 64x64, 62 x 32x46
agt_bconv       221 x 32x46
agt_perm        206 x 32x46 (104 corner-turn banks, 51 per output FIFO)
agt_perm_auto   104 x 32x46
agt_ntt         50 x 32x46 (twiddle sets of the ring)
agt_twid        50 x 32x46 (set FIFO), 9 x 32x46 in the last run (lane tables)
agt_cmd         10 x 32x46
agt_alu         none (its chunk RAMs of 288 bits a word stay in flip-flops)
==============  ========================================================

======================================  ==========  =========  ========================================
Counted (last run)                      Cells       Area       Macros
======================================  ==========  =========  ========================================
``agt_top`` run, lanes boxed            2,482,384   1,140,437  2,828 x 128x64, 8 x 64x64, 712 x 32x46
60 Barrett lanes of ``agt_mulred``      1,411,440   182,340    none
448 digit products ``agt_bconv_prod``   884,800     109,312    none
Total                                   4,778,624   1,432,089  as the run
======================================  ==========  =========  ========================================

The lanes are counted with the figures of their one-lane runs. The Barrett
lanes are 32 in ``agt_ntt``, 12 in ``agt_twid`` and 16 in ``agt_alu``. The
scratchpad's 2,736 register-file macros are 0.75 of the 1.43 mm². Two arrays
over 4,096 bits stay in flip-flops in this run, the factors of ``agt_bconv``
(2 x 6912) and the two-entry output FIFO ``u_out`` of ``agt_perm_auto``'s
write side (2 x 2528), which has since moved into RAM (see Limits).

The timing of the whole netlist in OpenROAD, as ``syn/run.sh`` runs it, did
not finish. Its buffer repair (``repair_design``) had grown to 9.9 GB in four
minutes when the machine had no memory left for the other jobs on it, and we
stopped it. A second attempt on two threads was stopped in the same step at
8.4 GB after two and a half minutes, for the same reason. Neither reached a
report. The netlist was then timed in OpenSTA alone with the same
``syn/sta.tcl``, constraints and slow-corner libraries, which took 3.0
minutes and 7.8 GB. OpenSTA builds no buffer trees, so every flip-flop output
and select of high fanout is one unbuffered cell (see Limits), and every
failing path below has such a stage of 0.86 to 3.6 ns. These figures say
where the fanout is, not whether the logic meets 400 MHz.

===============  ==========  =========  =====================================
Group            Endpoints   Slack      Longest single stage on the path
===============  ==========  =========  =====================================
u_bconv          124,556     -3179.7    3619.5 ps (``drain_chunk_q`` select)
u_ntt            25,335      -2744.0    1634.0 ps
u_perm           24,564      -2491.1    1659.3 ps
u_param          18,374      -1917.1    1934.9 ps
u_twid           16,699      -1610.2    862.8 ps
u_spad           401,581     -1398.6    1847.3 ps
u_perm_auto      32,409      -617.9     892.9 ps
u_strm           60,827      -483.3     1649.4 ps
u_alu            60,146      +609.4     95.1 ps
u_cmd            31,385      +450.2     91.6 ps
u_csr            7,597       +1665.6    99.5 ps
u_reset_sync     6           +2370.8    76.7 ps
ports            791         +1477.7    264.7 ps
===============  ==========  =========  =====================================

The whole netlist has a worst slack of -3179.7 ps, a total negative slack of
-8,020 ns and 8,116 failing endpoints in OpenSTA alone. ``agt_alu``,
``agt_cmd`` and ``agt_csr``, whose worst paths have no stage over 100 ps,
meet the clock with +450 ps or more, as in their own runs with buffer trees.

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

Read pass streams of agt_strm
-----------------------------

The read pass streams, the pool ``agt_strm_rpool`` with its 16 engines
(``agt_strm_rstream``) and two pull ports (``agt_strm_pull``), the landing
slot budget ``agt_strm_share`` and the write stream table
``agt_strm_wstream`` doubled the unit. A new run of the whole ``agt_strm``
(``syn/run.sh agt_strm full``) has 981,444 cells and 191,179 um² against
486,539 cells and 131,211 um² before, with the same macros. The pool has
384,858 of these cells, and 259,684 of them are the two pull ports' chunk
FIFOs and gearboxes. ABC spent about 12.5 minutes and 5.1 GB on each pull
gearbox, and synthesis took 54 minutes instead of 35.

The run has 2,549 failing endpoints. The worst path of each failing group
is below, with the part of the path spent in the module that holds its
long logic.

=============  =====  =======================================  ================================  ================
Group          Slack  Start point                              End point                         Long logic
=============  =====  =======================================  ================================  ================
``u_wstream``  -1197  ``axi_rsp_i[2128]``, B of port 3         ``u_wstream/acked_q[253]``        2,715 ps in
                                                                                                 ``u_wstream``
``u_rpool``    -135   ``g_engine[0].u_engine/state_q[2]``      ``g_engine[11].u_engine``         1,535 ps in
                                                               ``/con_seq_q[3]``                 ``u_share``
ports          -74    ``g_engine[0].u_engine/state_q[2]``      ``open_ready_o``                  1,535 ps in
                                                                                                 ``u_share``
=============  =====  =======================================  ================================  ================

In ``agt_strm_wstream`` the write responses and skips of a cycle were added
to the stream table one source at a time, as ``acks[entry] += 1`` for four
B responses and four skips. Each step read and wrote the entry picked by
its source, so the eight steps formed a chain of decoders and adders behind
the B response. Each entry now compares the entries of all eight sources
side by side, counts its matches and adds the count to ``acked_q`` once.
The counts and their cycle are the same as before.

In ``agt_strm_share`` the sum of the four load limits and the 16 engine caps
was formed one term after the other, and the room it leaves becomes
``open_ready_o`` and the engines' opening in the same cycle. The sum was then
made a balanced adder tree, which left a second serial step. The load stream
admitted or widened in the same cycle (``raise_add``) was chosen after the
sum, and the room for an opening added that raise to the sum after the choice.
Now only the 16 engine caps go through the tree, of four levels. Beside it,
the load limits are summed and the limit after each possible raise is formed,
with and without the opening's cap. Each fit and room check compares the cap
sum with the bound these leave, so the room of an opening is checked for every
possible raise at once and the admission choice only selects one of the
results. A register on the sum would let two openings in successive cycles see
the same room, which breaks the budget rule, so the sum stays unregistered.

All three changes are meant to keep the behaviour cycle for cycle. For the
adder tree alone, eqy proved 106 partitions of ``agt_strm_share`` equal before
and after, and its SAT strategy did not decide the partition of the sum itself
within four minutes. The present ``agt_strm_share`` was then proved equal to
the adder tree RTL in both builds, 54 partitions in the full build and 39 in
the small one, in 3 and 0.6 minutes. The nets of the tree and its leaves, and
the limits (``counted`` and ``raised``), were left unmatched, so that every
partition reaches back to the registers and ports, which both versions share.
Against the serial sum, the same setup proved 27 of the 54 partitions of the
full build, ``open_room_o`` among them in 13 minutes, and we stopped it after
27 minutes on the admission choice (``raise_any``), so the present RTL is not
proved equal to the serial sum. The modules were also synthesized and timed
alone in the full build, with the 500 ps input and output budgets of the
constraints on their ports.

================  ================================  ======  =======  ================================
Design (full)     RTL                               Cells   Slack    Worst path
================  ================================  ======  =======  ================================
agt_strm_share    sum one term after the other      1,515   -124     ``cap_i[15]`` to ``open_room_o``
agt_strm_share    balanced adder tree               1,534   -92      ``cap_i[13]`` to ``open_room_o``
agt_strm_share    room per raise beside the caps    1,568   +439     ``cap_i[16]`` to ``open_room_o``
agt_strm_wstream  parallel count                    72,263  +911     ``open_i[14]`` to ``left_q[102]``
agt_strm_wstream  parallel count, B response path   72,263  +986     ``b_job_i[4]`` to ``acked_q[389]``
================  ================================  ======  =======  ================================

The commands were ``syn/run.sh agt_strm_share full`` and ``syn/run.sh
agt_strm_wstream full``, with the earlier RTL of ``agt_strm_share`` in a copy
of the tree for the first row, and ``SYN_THROUGH=b_response=b_job_i*`` for
the B response path. From the B response port to ``acked_q`` the logic of
``agt_strm_wstream`` now takes 1,014 ps, against 2,715 ps inside
``u_wstream`` in the whole run before. In ``agt_strm_share`` the adder tree
gained 32 ps on the port path, and the room check per raise 531 ps more. From
``cap_i`` to ``open_room_o`` the logic now takes 1,061 ps, against about
1,590 ps with the tree alone. Its worst path runs through the four levels of
the cap tree, one compare with a bound and the pick by the admission choice,
and the worst path into a register, the admission flags ``admitted_q``, has
+872 ps.

A new run of the whole ``agt_strm`` on the RTL with all three changes
(``syn/run.sh agt_strm full``) has no failing endpoint. It has 991,384 cells
and 192,171 um², and its worst slack is +11 ps, from ``wt_valid_q`` of the
write engine of port 0 to a ``have_q`` bit of ``agt_strm_load`` in stream 3.
The load stream groups are the tightest, at +11 to +67 ps, as they were at +37
to +67 ps in the run before the changes. The pool ``u_rpool`` has +103 ps, the
opening port ``open_ready_o`` +368 ps, ``u_share`` +873 ps and ``u_wstream``
+469 ps, and every read and write port group +259 ps or more. Synthesis took
131 minutes on one core, which it shared with the unit benches for the first
96.

Netlist checks
--------------

The netlist checks run on the reduced configuration (``AGT_CFG_REDUCED``,
``rtl/agt_reduced.f``), a verification configuration of the whole top level
and not a product build. It keeps the small build's row of 32 butterflies
and 16 banks, its 8 ALU lanes and 12 twiddle lanes, so the scratchpad,
transform, automorphism and ALU datapaths are the small build's. It runs
N = 2^12 only with 2 Q and 2 P limbs, and it has 1,024 rows a bank, 2
contexts, 2 parameter slots, 1 job slot, 4 conversion lanes, 8 read and 8
write slots and 2 prefetch entries. The small build's netlist (2,433,061
cells without its lane boxes, 344 MB) does not compile here, in Icarus
(14 GB after two minutes) or in Verilator (7 GB cap). Neither did the
reduced configuration before this one, which had the small build's slots,
contexts and lanes with 8 and 8 limbs (2,436,701 cells, 345 MB, Icarus out
of a 12 GB cap).

Two RTL changes were needed for one job slot, and neither changes the full
or small build. The pass-stream entry of ``agt_strm_wstream`` has no job
bits with one slot, so the job index is shifted out of a widened copy of
the entry, and the range assertion on the reference counts of
``agt_param`` is left out where the count's single bit holds every value.
Fewer ALU lanes do not elaborate today. At 4 or 2 lanes the output of the
gearbox of ``agt_strm_pull`` no longer matches the lane vector (Verilator
``WIDTHTRUNC``, 144 against 128 bits at 4 lanes). The row geometry is fixed
at 16 or 64 banks, because ``agt_ntt_pkg``, ``agt_perm_auto_pkg`` and
``agt_twid`` choose their passes and maps for exactly these.

The reduced RTL lints clean (``make lint-reduced``) and passes
``single_ntt`` of the top-level tests (``python3 -m pytest syn/netlist -k
rtl``, 3 minutes with its build). ``make elab-reduced`` was not run on it.
The unit benches of the changed modules pass (``dv/unit/strm/test_strm.py``
in both builds and ``test_csr[small]`` of ``dv/unit/csr/test_csr.py``).
``test_csr[full]`` is a long test and was not run.

``make netlist-check`` makes the netlist with ``syn/netlist.sh agt_top
reduced`` in ``build/syn_reduced_agt_top`` and then runs the three tests of
``syn/netlist/test_netlist.py``, each step under ``NETLIST_TIMEOUT`` (3 h)
and an address-space cap of ``NETLIST_MEMORY_CAP`` (10 GB). No netlist is
committed. The Barrett and digit-product lanes are black boxes in the
netlist, so ``syn/netlist.sh`` writes them beside it as RTL elaborated by
Yosys under the module names of the boxes. The register files are the
behavioural models of ``syn/models``.

================  ==========  ==================================================
Test              Simulator   What it checks
================  ==========  ==================================================
test_rtl_ntt_job  Verilator   ``single_ntt`` on the reduced build's RTL, so that
                              a failure of the netlist is the netlist's
test_reset_known  Icarus      the platform's cell models (``*RVT*.v`` and
                              ``empty.v``) as they are. Every register, RAM and
                              the reset input start unknown, the reset is held
                              for eight cycles, and the AXI valids and readies,
                              the APB ready and error and the interrupts are
                              sampled at the release and in each of the 32
                              cycles after it. An X or Z on any of them fails.
test_ntt_job      Verilator   ``single_ntt``, one NTT job of two limbs at
                              N = 2^12 from the doorbell to the status
                              write-back, checked against the model
================  ==========  ==================================================

Verilator does not read the sequential UDP tables of the platform's
flip-flop models, so ``test_ntt_job`` takes the platform's combinational
cell files, the flow's ``dff.v`` for the flip-flops without reset, and
``syn/netlist/agt_netlist_flops.v`` for the flip-flop with asynchronous set
and reset, which follows the platform's table. Yosys writes some wide port
connections as one concatenation on one line, past Verilator's limit of
40,000 preprocessor tokens a line, so the test compiles a copy in
``build/netlist_reduced`` with those lines broken after their commas, and
gcc runs at ``-O0``. Icarus runs the platform's reset flip-flop with
``-gno-specify``.

The netlist of this configuration was made on the present RTL
(``syn/netlist.sh agt_top reduced`` under nice and a 10 GB cap, with a
machine load of 17 to 24): 80.5 minutes, 3.5 GB peak, 1,703,713 cells and
370,008 um² without the lanes, in a 226.8 MB netlist, with ABC taking 64%
of the time. That is 30% fewer cells than the configuration before, because
most cells are in the units that keep the small build's row (scratchpad,
transform, automorphism and ALU). Neither netlist test passes on it. Both
simulators ran out of the 10 GB cap while compiling, each run alone:

================  =====================================  ========  ============
Test              Result                                 Run time  Peak memory
================  =====================================  ========  ============
test_rtl_ntt_job  pass                                   3 min     not measured
test_reset_known  fails, ``std::bad_alloc`` in Icarus's  1.3 min   9.8 GB
                  compiler (``ivl``)
test_ntt_job      fails, ``std::bad_alloc`` in           1.0 min   9.7 GB
                  Verilator before any C++ was written
================  =====================================  ========  ============

The runs were ``python3 -m pytest syn/netlist -k reset`` and ``-k "ntt_job
and not rtl"``, each under ``prlimit --as=10000000000``. Both need a larger
cap or a smaller netlist. A smaller netlist needs a row of 8 banks or fewer
than 8 ALU lanes, which the RTL does not offer today (see above). A Verilator
build with the cell functions read from the Liberty files as modules, the
hierarchy kept, ``-O1``, ``--output-split`` and ``--x-assign unique
--x-initial unique`` was not tried.

Misses
------

Paths with negative slack that are not fixed, and runs that give no figure:

=================================  ====================  ==============================================================
Path or run                        Figure                Cause
=================================  ====================  ==============================================================
``aw_ready`` to ``agt_strm_load``  -30 ps, 20 endpoints  AW issue waited on ``aw_ready`` (fixed, see above)
B response to ``acked_q``          -1197 ps              ``agt_strm_wstream`` counted the responses of a cycle one
                                                         source after the other (fixed, +469 ps in the whole
                                                         ``agt_strm``, see Read pass streams of agt_strm)
Engine state to ``open_ready_o``   -135 ps               ``agt_strm_share`` summed the slot budget one term after the
and the engines                                          other and added the chosen raise after the admission choice,
                                                         fixed, +439 ps alone and +103 ps in the whole ``agt_strm``
``agt_top`` (small), first run     no figure             90 min limit reached in ABC, at ``agt_twid``'s set FIFO
``agt_top`` (small), timing        -3179.7 ps without    OpenROAD's buffer repair of 2.5 million cells stopped at
                                   buffer trees          9.9 GB for the machine's memory, OpenSTA alone has no buffer
                                                         trees (see Small build whole)
``make netlist-check``             reset test and NTT    the reduced build's netlist (1,703,713 cells, 227 MB, 80 min
                                   job fail              to make) runs Icarus and Verilator out of a 10 GB cap while
                                                         compiling, see Netlist checks
=================================  ====================  ==============================================================

Limits
------

The round-robin arbiter ``agt_rr_arb`` scanned its requests in a loop from
the pointer, which mapped to a chain as long as the number of requesters. In
``agt_param`` its 16-way commit arbiter made 312 endpoints fail by up to 1.75 ns.
The arbiter now masks the requests below the pointer and takes the lowest set
bit with one add. Yosys proved the two versions equivalent by induction for 1,
3, 5 and 16 requesters, and the 64-requester proof did not finish in five
minutes.

The twiddle set FIFO of ``agt_twid`` (``u_sets``), the output FIFOs of
``agt_perm`` (``u_gout`` and ``u_sout``) and the row buffers of ``agt_alu``,
which were split into halves of at most 4,096 bits, now sit behind
``agt_ram_1r1w`` (see RAM macros). One array over 4,096 bits still stays in
flip-flops in both builds, beside the power array below. The factors of the two group banks of ``agt_bconv``
(``factor_q``, 2 x 6912) are read by the range check as every input of one
output in a cycle, and by the MAC array as one input of every output in the
same cycle, so one register file with a single read port cannot hold them
without a second copy or a change to the check. The output FIFO ``u_out`` of
``agt_perm_auto``'s write side (2 x 2528 in the small build), found in the
small build's whole run, was the other one and is now an ``agt_ram_fifo`` of three entries, one
more than the register FIFO had because an entry shows a cycle later. The
``agt_perm_auto`` unit benches of both builds and the small build's
top-level automorphism tests (``dv/tests/test_top_small_ops_auto.py``) pass
on it, and back-to-back
limbs take 824 cycles in the small build (822 before) and 554 and 551 in the
full build (553 and 551). The small build's whole run is of the RTL before
the move, and the reduced build's netlist (see Netlist checks) is of the RTL
after it. ``SYNTH_MEMORY_MAX_BITS`` stays at
65,536 so that it passes the flow's check, and ``syn/report.py`` lists every
such array per run.

The working power array of ``agt_twid_derive`` (``power_q``, 128 x 36 in the
full build, over 4,096 bits, and 32 x 36 in the small one) also stays in flip-flops. Three
derivation lanes read and write it at any index in one cycle, which a
one-read one-write macro cannot serve. The lane tables of the four limb
slots that it fills are in the lane table RAM above.

The pipeline arrays of ``agt_bconv_mac`` and ``agt_bconv_red`` were unpacked
arrays written in loops, and Yosys read each of them as a memory with one
write port per lane (256 in ``agt_bconv_mac``). With them, a run of
``agt_bconv`` stayed in the check pass at the start of coarse synthesis for
15 minutes, and with packed arrays the same run went through coarse synthesis
to ABC. The arrays are packed now, and the logic is unchanged.

The timing is before placement, with ideal clocks and no wire load, and with
ABC's area script, whose paths are slower than those of its speed script.
Runs before the register shells timed a design with black boxes in OpenSTA
alone, because OpenROAD links only cells with a LEF view. Such a run has no
buffer trees on its high-fanout nets, and a stage of more than a nanosecond
on such a path is that and not logic depth. This applies to the ``agt_csr``,
``agt_twid`` and ``agt_alu`` rows.

Layout
------

The layout flow is the stock OpenROAD flow on ASAP7, from the same
``syn/config.mk`` and ``syn/constraint.sdc`` as synthesis. ``syn/pnr.sh
DESIGN BUILD`` runs it in ``build/pnr/<build>_<design>`` with ``LAYOUT=1``,
which keeps every multiplier lane in its unit because a black box has no LEF
view to place. The floorplan is sized at 40% core utilization with a
placement density of 0.60, and the macros keep a 2 um halo. A submodule
with many ports for its logic needs more die edge for its pins than that
floorplan gives, so ``syn/config.mk`` sets a fixed die for it by design name
(an 80 um square for ``agt_strm_ctrl`` with 2,555 ports, 70 um for
``agt_perm_auto_intake`` with 2,124, 30 um for ``agt_strm_store`` with
774, and 310 um for the full build's ``agt_bconv_wbuf`` with 12,473). Timing
is checked at the slow corner (WC) and the fast corner (BC) with the 2.5 ns
clock of the constraints.

A design goes through layout whole when its synthesized netlist has at most
40,000 cells. ``syn/pnr.sh`` stops a larger one after synthesis, and such a
unit is laid out as its submodules, down to its replicated lanes and control
blocks. A submodule run uses the submodule's own default parameters, which
come from the configuration struct of the build, so most submodules need one
run per build. Where a submodule has the same ports and the same elaborated
logic in both builds (compared with Yosys after elaboration), one run serves
both and the tables give its build as "both".

A submodule that is over the limit in both builds runs at a reduced size.
``BUILD=layout`` selects the configuration ``AGT_CFG_LAYOUT`` of ``agt_pkg``,
which is the small build with 32 contexts instead of 16 and four
base-conversion lanes (one output position) instead of 64. It is used by
layout runs only. ``agt_spad_rotate`` takes its word count from ``agt_spad``
rather than from the configuration, so its run is given the word count of its
build's instance (16 in the small build, 64 in the full one), and the small
build's rotation stands for the full build's, which has two more multiplexer
levels.

``syn/pnr_check.py`` reads each run's reports and fails a run on any of
these: a flow step that stopped, a missing or cut-off report, a signal net
without wires, a violation left in the detailed router's DRC report, or a
negative worst setup or hold slack at either corner. The setup and hold
figures include the recovery and removal checks of the reset. The routed
figures come from ``syn/pnr_final.tcl``, which the flow runs after its own
final report, with parasitics extracted by OpenRCX.

Constraints
~~~~~~~~~~~

Every input and output has a 500 ps maximum and a 50 ps minimum delay against
the clock, the reset included. There is one timing exception, on the reset
port. Synthesis and placement see the reset as a single unbuffered net, so it
is a false path until placement has built its buffer tree. The layout flow
removes the exception before clock tree synthesis (``syn/pnr_cts.tcl``), so
the repair after clock tree synthesis and every later report time the reset
as recovery and removal against the propagated clock.

From clock tree synthesis on, the input delays are also counted from the
clock at a register of the design rather than from the ideal clock edge.
``syn/pnr_cts.tcl`` gives every input delay the clock pin of the first
edge-triggered register as its reference pin. In the whole chip each input
of a unit comes from a register on the same clock tree, so its launch clock
arrives with about the insertion delay of the capturing register, and the
50 ps minimum stands for that register's clock-to-output time and wire less
the skew between the two. Counted from the ideal edge, every input hold and
reset removal check lost the whole insertion delay. In the small
``agt_strm_swb`` the tree takes 126 ps at WC (two buffer levels). Before
the repair the worst removal slack at WC was -50 ps and the worst input hold
slack -64 ps, and the repair gave up at its buffer limit (RSZ-0060) after 227
hold buffers. With the reference pin, the same placed design has a worst hold
slack of +38 ps before any repair. OpenSTA keeps one reference pin for
the minimum and the maximum delay of a port, so the setup checks from the
inputs start at the same register's clock. The runs before this change
timed both from the ideal edge, and the results below keep them in a table
of their own.

Running
~~~~~~~

``make pnr`` runs every ``build:design`` pair of ``PNR_RUNS``, ``PNR_JOBS``
at a time (2), on ``PNR_CORES`` cores each (2), on the cores in ``PNR_CPUS``
and under an address-space cap of ``PNR_MEMORY_CAP`` bytes per run (12 GB),
and then ``syn/pnr_check.py`` prints the table below and fails on any fault.
One run is started with ``make pnr-unit UNIT=agt_ntt_bfly BUILD=full``, where
``BUILD`` names the configuration. ``PNR_CELL_LIMIT`` sets the cell limit
of ``syn/pnr.sh`` (40,000), and a limit of 0 stops every run after synthesis,
which gives a design's cell count in a few minutes. Runs of 1,000 to 5,000
cells took 4 to 33 minutes on one or two cores, 13,711 cells took 81 minutes
and 5.0 GB, and 27,631 cells took 87 minutes and 8.3 GB, so each run is kept
near or below 30,000 cells. The cap limits one run only. Two large runs
beside other jobs can still exhaust the machine's memory, and then the
kernel stops the largest process.

.. code-block:: sh

   make pnr PNR_RUNS="full:agt_ntt_bfly small:agt_ntt_addr" PNR_JOBS=2
   python3 syn/pnr_check.py build/pnr/full_agt_ntt_bfly

Plan
~~~~

The table gives each unit's synthesized size from the Results above and the
form it takes in layout. Every unit of the full build is over 40,000 cells
except ``agt_param``. In the small build only ``agt_ntt``, ``agt_perm``,
``agt_spad`` and ``agt_twid`` have been synthesized whole, each with its lanes
or banks boxed and already over the limit. The other units of the small
build are smaller than in the full build but hold the same multiplier lanes
and wide buffers, so they are split the same way. The layout runs are listed
in the order of the plan, the smallest distinct submodules of every unit
first.

=============  ==================  ==================  ======================================================
Unit           Cells, full         Cells, small        Form in layout (both builds unless named)
=============  ==================  ==================  ======================================================
agt_csr        68,546              not synthesized     ``agt_csr_ctx``, in the full build at the reduced size
                                                       of ``BUILD=layout`` (30,836 cells against 60,592), and
                                                       the whole ``agt_csr`` with its register decode in the
                                                       small build and at ``BUILD=layout``
agt_param      30,250              not synthesized     whole
agt_cmd        377,701             not synthesized     ``agt_cmd_open``, ``agt_cmd_alloc``, ``agt_cmd_end``,
                                                       ``agt_cmd_const``, ``agt_cmd_plan``, ``agt_cmd_issue``,
                                                       ``agt_cmd_disp``, ``agt_cmd_ring``, ``agt_cmd_seq`` and
                                                       its four parts, ``agt_ksw``, ``agt_ksw_setup``,
                                                       ``agt_ksw_pass``
agt_strm       991,384             not synthesized     ``agt_strm_share``, ``agt_strm_ctrl``, ``agt_strm_store``,
                                                       ``agt_strm_swb``, ``agt_strm_dfetch``, ``agt_strm_load``,
                                                       ``agt_strm_rstream``, ``agt_strm_pf``,
                                                       ``agt_strm_wr_port``, ``agt_strm_rd_port``,
                                                       ``agt_strm_pack``, ``agt_strm_unpack``,
                                                       ``agt_strm_pull``, ``agt_strm_rpool``, and
                                                       ``agt_strm_wstream`` in the small build only (23,735
                                                       cells against 72,263 in the full build)
agt_spad       352,210 (banks      68,838 (banks       ``agt_spad_bank`` (the same in both builds), and
               boxed)              boxed)              ``agt_spad_rotate`` at the small build's 16 words
                                                       (25,088 cells), which stands for the full build's 64
                                                       words (141,312)
agt_ntt        not synthesized     34,121 (lanes       the lane ``agt_ntt_bfly`` with its Barrett multiplier
               whole               boxed)              (the same in both builds), ``agt_ntt_addr``.
                                                       ``agt_ntt_ring`` holds 32 or 128 such lanes, so its own
                                                       logic has no layout
agt_twid       287,094 (lanes      176,555 (lanes      ``agt_twid_seed``, ``agt_twid_derive``, and the Barrett
               boxed)              boxed)              lane as in ``agt_ntt_bfly``
agt_perm       not synthesized     144,379             ``agt_perm_turn``, and ``agt_perm_lanes`` in the small
               whole                                   build only (17,170 cells against 83,319)
agt_alu        1,369,655 (lanes    not synthesized     ``agt_alu_store`` in the full build, and in the small
               boxed)                                  build one of its eight row buffers (``agt_ram_1r1w``
                                                       at 288 bits by six rows), which also stands for the
                                                       24 operand buffers of ``agt_alu_fetch`` (288 bits by
                                                       four rows). ``agt_alu_fetch`` is over the limit in
                                                       both builds, and ``agt_alu_lanes`` holds two Barrett
                                                       multipliers per lane, the one of ``agt_ntt_bfly``
agt_perm_auto  1,086,992           not synthesized     ``agt_perm_auto_addr``, ``agt_perm_auto_intake``,
                                                       ``agt_perm_auto_wr``, ``agt_perm_auto_tag``,
                                                       ``agt_perm_omega`` (the same in both builds),
                                                       ``agt_perm_turn``
agt_bconv      144,746 (MAC and    not synthesized     ``agt_bconv_prod`` and ``agt_bconv_recip`` (each the
               reduction boxed)                        same in both builds), ``agt_bconv_intake``,
                                                       ``agt_bconv_wbuf``. The MAC array and the reduction are
                                                       over the limit even at one output position (Not run)
agt_top        not finished        own logic 16        the eleven units above
=============  ==================  ==================  ======================================================

Layout results
~~~~~~~~~~~~~~

The runs below were made with ``syn/pnr.sh`` on a copy of the tree and read
with ``syn/pnr_check.py``. The first eight ran at most two at a time on two
cores each, while the machine's load average was 20 to 30 from other jobs for
most of them, so a step got about half a core per thread. It fell below 10
for the last two (``agt_ntt_addr`` and the end of ``agt_twid_seed``). The
later runs ran in two queues, one on two cores and one on one core, under
``nice`` and an address-space cap of 9 GB each, at a load average of 12 to
16. The ten rows from ``agt_strm_share`` (small) to ``agt_strm_swb`` (small)
ran in two queues on two cores each, with ``nice`` and the 12 GB
address-space cap of ``make pnr``, at a load average of about 4. The last
three rows, and the runs of the next table, ran in this tree's ``build/pnr`` in
two queues around ``syn/pnr.sh``, at most two runs at once, on two cores
each (``NUM_CORES=2``) under ``nice -n 15`` and a 7 GB address-space cap
(``prlimit --as=7000000000``), while other jobs held the load average at 18
to 25. Cells is the synthesized count, Placed the count after timing repair
and clock tree synthesis without fill and tap cells, and Area their area in
square microns. Slack is in picoseconds, and peak memory is the largest
resident size of one flow step. ``agt_bconv_prod``, ``agt_bconv_recip`` and
``agt_ksw_size`` have the same logic in both builds, so their rows stand for
both. The ``agt_ksw_size`` and ``agt_ntt_addr`` runs were started with
``make pnr-unit``, the others by a queue around ``syn/pnr.sh``.

====================  =====  ======  ======  =====  ========  =======  ========  =======  ===  ========  ========  =======  ======
Design                Build  Cells   Placed  Area   WC setup  WC hold  BC setup  BC hold  DRC  Unrouted  Wall min  Peak GB  Result
====================  =====  ======  ======  =====  ========  =======  ========  =======  ===  ========  ========  =======  ======
agt_bconv_prod        small  1,975   1,994   242    +892      +47      +1490     +46      0    0         9.9       1.6      pass
agt_bconv_recip       full   1,089   1,222   154    +1376     +8       +1722     +28      0    0         15.5      1.4      pass
agt_strm_share        full   1,568   1,722   182    +371      +5       +985      +26      0    0         9.6       1.3      pass
agt_perm_auto_addr    full   4,768   5,152   546    +71       +207     +870      +150     0    0         22.4      1.5      pass
agt_cmd_open          full   1,250   1,695   139    +716      +2       +1166     +24      0    0         14.3      1.3      pass
agt_ksw_size          full   1,162   1,252   174    +1531     +8       +1796     +28      0    0         7.1       1.3      pass
agt_ntt_addr          small  1,630   1,786   180    +339      +100     +1006     +100     0    0         3.9       1.2      pass
agt_twid_seed         full   13,711  15,096  1,942  +389      +14      +998      +11      0    0         81.2      5.0      pass
agt_cmd_open          small  335     619     51     +1154     +13      +1353     +29      0    0         2.9       1.0      pass
agt_strm_swb          full   561     1,110   120    +1624     +5       +1828     +28      0    0         7.2       1.0      pass
agt_strm_store        full   963     1,557   165    +1312     +6       +1414     +23      0    0         16.0      1.2      pass
agt_strm_ctrl         full   2,101   3,164   316    +1050     +12      +1294     +18      0    0         33.2      3.0      pass
agt_cmd_alloc         full   2,008   2,245   260    +359      +2       +988      +27      0    0         28.2      3.5      pass
agt_ntt_bfly          full   27,631  28,659  3,847  +359      +55      +1275     +24      0    0         86.7      8.3      pass
agt_cmd_end           full   2,444   3,581   373    +763      +4       +1146     +29      0    0         12.8      1.3      pass
agt_cmd_alloc         small  1,063   1,198   135    +543      +21      +1063     +32      0    0         4.8       1.3      pass
agt_cmd_end           small  987     1,763   208    +830      +9       +1209     +30      0    0         6.2       2.3      pass
agt_perm_auto_intake  small  1,828   2,393   299    +1224     +14      +1376     +18      0    0         7.2       2.6      pass
agt_bconv_intake      full   2,971   3,832   481    +1168     +41      +1347     +33      0    0         15.8      2.6      pass
agt_strm_share        small  807     886     92     +713      +5       +1140     +24      0    0         6.2       1.2      pass
agt_strm_store        small  683     1,224   132    +1352     +7       +1431     +28      0    0         10.2      2.0      pass
agt_cmd_const         small  165     221     28     +1269     +10      +1394     +32      0    0         5.5       1.0      pass
agt_cmd_const         full   329     414     47     +1194     +9       +1360     +32      0    0         5.9       1.1      pass
agt_perm_auto_addr    small  1,602   1,760   178    +276      +199     +960      +146     0    0         6.0       1.2      pass
agt_ntt_addr          full   10,608  10,876  1,078  +77       +100     +857      +100     0    0         26.3      5.7      pass
agt_bconv_intake      small  1,532   2,522   327    +1214     +11      +1376     +16      0    0         11.4      2.7      pass
agt_cmd_plan          small  5,656   6,144   718    +831      +14      +1200     +23      0    0         25.2      3.8      pass
agt_cmd_plan          full   5,722   6,212   725    +844      +14      +1198     +25      0    0         25.2      3.7      pass
agt_strm_swb          small  654     -       -      -         -        -         -        -    -         2.6       0.4      fail
agt_strm_ctrl         small  995     1,703   170    +1076     +23      +1318     +21      0    0         21.8      2.9      pass
agt_perm_auto_intake  full   2,295   3,019   363    +1139     +8       +1335     +15      0    0         29.5      2.8      pass
agt_strm_row_buf      full   1,457   1,627   239    +1612     +5       +1816     +23      0    0         18.8      1.4      pass
====================  =====  ======  ======  =====  ========  =======  ========  =======  ===  ========  ========  =======  ======

Every run that reached routing has no open or DRC violation and meets setup
and hold at both corners. ``agt_strm_swb`` of the small build stopped in
clock tree synthesis, where the hold repair reached its buffer limit. It found
169 endpoints with hold violations, the worst at -64 ps on ``state_q[2]``,
inserted 227 buffers and still left -36 ps at the ``beat_o`` registers, so
the run has no figures after placement. Its row gives the synthesized count
and the flow's wall time and peak memory up to that step. The cause is the
insertion delay of the clock tree against the input delays counted from the
ideal clock edge, described under Constraints. The repair's buffer limit was
not raised. With the input delays counted from a register clock the run
passed without a hold buffer (next table).
``agt_strm_ctrl`` and ``agt_strm_store`` first stopped at pin placement, because the floorplan at 40% utilization gave too
little die edge for their ports, and they passed on the fixed dies described
under Layout. ``agt_strm_ctrl`` is placed at 5% utilization on its 80 um die,
which is why a design of 2,101 cells took 33 minutes and 3.0 GB.
``agt_perm_auto_intake`` (full, 2,295 cells) and ``agt_bconv_intake`` (full,
2,971 cells) stopped at pin placement in the same way, with 2,124 and 2,230
ports against 1,164 and 1,360 pin positions. They now have 70 um dies, and
``agt_bconv_intake`` (full) and ``agt_perm_auto_intake`` (small) passed on
them, and so did the full build's ``agt_perm_auto_intake`` later. The dies
are set per design, so the small build's ``agt_strm_store`` and
``agt_bconv_intake`` were placed on the same 30 um and 70 um dies as the full
build's. The worst setup path of ``agt_perm_auto_addr``, +71 ps at WC, runs from the ``kind_i``
port through the address generator to ``addr_o``, a path that the constraints
give 1.5 ns of the cycle. In ``agt_strm_share`` the worst setup path is the
one from the caps to ``open_room_o`` described above, +371 ps after routing
against +439 ps in synthesis. The tightest hold checks, 2 to 13 ps, start at
input ports with the 50 ps minimum delay, or are removal checks of the reset,
which the repair after clock tree synthesis holds just above zero.

The lane ``agt_ntt_bfly`` with its Barrett multiplier (27,631 cells, the
same in both builds) is the Barrett lane of ``agt_ntt``, ``agt_twid`` and
``agt_alu_lanes``. Its first run was stopped by a 90-minute limit per run
after 56 minutes in the detailed router. The run in the table had no time
limit. The kernel's out-of-memory killer stopped its detailed router once, at
6.9 GB, while other jobs held most of the machine's memory, and the run was
resumed from its global routing with the same settings. Its wall time is the
16 minutes up to global routing plus the resumed part. Global routing had no
overflow and used 10.5% of the routing resources. The detailed router left
4,082 violations after its first pass, three quarters of them on M2 where the
cell pins are reached, then 286, 100, 4, 1 and 1, and none after the seventh
pass, in 68 minutes at up to 8.3 GB. The utilization and placement density
were therefore left at 40% and 0.60. Its worst setup path at WC has +359 ps,
against +434 ps with placement parasitics.

The runs below were made after the input delays were counted from a register
clock (Constraints), in the queues described above, and were read with
``syn/pnr_check.py``, which printed this table. ``agt_ram_1r1w`` is the
small build's ALU row buffer, 288 bits by six rows.

================  =====  =====  ======  ====  ========  =======  ========  =======  ===  ========  ========  =======  ======
Design            Build  Cells  Placed  Area  WC setup  WC hold  BC setup  BC hold  DRC  Unrouted  Wall min  Peak GB  Result
================  =====  =====  ======  ====  ========  =======  ========  =======  ===  ========  ========  =======  ======
agt_strm_swb      small  654    1,008   125   +1578     +47      +1820     +36      0    0         12.4      1.2      pass
agt_strm_rstream  small  3,932  4,470   524   +790      +45      +1265     +37      0    0         57.8      3.3      pass
================  =====  =====  ======  ====  ========  =======  ========  =======  ===  ========  ========  =======  ======

Both passed, and the repair after clock tree synthesis found no hold
violation in ``agt_strm_swb``. The run of ``agt_ram_1r1w`` (small, 10,281
cells) was stopped after 74 minutes in the second pass of the detailed
router, which had 1,058 violations left from its first, so it has no layout
figure. Its global routing alone took 19 minutes. The full build's
``agt_bconv_wbuf`` stopped at pin placement, with 12,473 pins against 9,580
positions on the floorplan at 40% utilization. It now has the 310 um die
described under Layout and was not run again on it. The small build's
``agt_bconv_wbuf`` stopped after synthesis with 60,847 cells, over the limit
(below).

Not run
~~~~~~~

The rest of the plan has not been laid out. Of the 89 runs of ``make pnr``'s
list, 33 in the tables above passed, and the three runs named above failed,
stopped over the cell limit or did not finish. The other 53 have not been
started and have no layout figure:

=====================  =============
Design                 Builds
=====================  =============
``agt_spad_rotate``    small
``agt_strm_gearbox``   full
``agt_perm_omega``     full
``agt_spad_bank``      full
``agt_twid_seed``      small
``agt_csr_ctx``        layout, small
``agt_alu_store``      full
``agt_perm_turn``      full, small
``agt_strm_dfetch``    full, small
``agt_strm_load``      full, small
``agt_strm_rstream``   full
``agt_ksw_setup``      full, small
``agt_cmd_seq_const``  full, small
``agt_cmd_seq_fault``  full, small
``agt_cmd_seq_data``   full, small
``agt_cmd_seq_slots``  full, small
``agt_ksw``            full, small
``agt_ksw_pass``       full, small
``agt_cmd_issue``      full, small
``agt_cmd_disp``       full, small
``agt_cmd_ring``       full, small
``agt_strm_pf``        full, small
``agt_strm_wr_port``   full, small
``agt_strm_rd_port``   full, small
``agt_twid_derive``    full, small
``agt_perm_auto_wr``   full, small
``agt_perm_auto_tag``  full, small
``agt_param``          full, small
``agt_perm_lanes``     small
``agt_strm_wstream``   small
``agt_csr``            small, layout
=====================  =============

``make pnr`` as a whole has not been run, and it fails on ``agt_bconv_wbuf``
of the small build, which is over the limit (below). The sizes of the next
ones in the plan were measured with ``PNR_CELL_LIMIT=0``, and all of them are
under the limit:

======================  ======  ======
Submodule               Build   Cells
======================  ======  ======
agt_twid_seed           small   10,424
agt_csr_ctx             small   14,428
agt_perm_lanes          small   17,170
agt_strm_wstream        small   23,735
agt_spad_rotate         small   25,088
agt_perm_turn           small   25,960
agt_csr_ctx             layout  30,836
agt_csr                 layout  35,763
======================  ======  ======

The submodules below are over the 40,000-cell limit in their own default
form. Their cell counts come from the Results above unless the table names
``syn/pnr.sh``, and the last column gives the form that stands for them in
``make pnr``, if any.

====================  ===========================  =======================================================
Submodule             Cells                        Cause and form in layout
====================  ===========================  =======================================================
agt_alu_fetch         826,605 (full, buffers in    24 operand buffers (three operands by eight chunks).
                      flip-flops)                  In the small build each is 1,152 bits in flip-flops,
                                                   and the row-buffer run of ``agt_alu_store`` below,
                                                   with six rows instead of four, stands for them. In the
                                                   full build each is 4,608 bits in 26 register-file
                                                   macros (624 macros). The task table and feeder around
                                                   the buffers have no layout
agt_alu_lanes         not synthesized              two ``agt_mulred`` per lane, where one is 23,524
                                                   cells, so even one lane is over the limit. The Barrett
                                                   lane is laid out in ``agt_ntt_bfly``, and the adders
                                                   around it are not
agt_alu_store         87,346 (small), measured by  eight row buffers of 288 bits by six rows in
                      ``syn/pnr.sh``               flip-flops. One of them is laid out as
                                                   ``agt_ram_1r1w`` (small, 10,281 cells). The full build
                                                   keeps the buffers in macros and is in the plan
agt_bconv_wbuf        60,847 (small), measured by  four row buffers of 2,880 bits in flip-flops, where the
                      ``syn/pnr.sh``               full build (2,086 cells) has macros. No smaller form is
                                                   in ``make pnr``, which fails on this run
agt_bconv_mac         794,661 (full), 198,874      1,024 and 256 digit products, counted without them.
                      (small), 63,843 at one       ``BUILD=layout`` has four lanes, which is one output
                      position (``syn/pnr.sh``)    position, the least the array allows. No form
agt_bconv_red         363,328 (full), 88,383       768 and 192 digit products, counted without them, and
                      (small), 44,356 at one       twelve products per position. No form
                      position (``syn/pnr.sh``)
agt_ntt_ring          110,721 (full, lanes boxed)  twiddle set registers and the lane interconnect
                                                   around 32 or 128 lanes of 27,631 cells. No form
agt_csr around        68,546 (full, with the       the register decode is laid out with the whole
agt_csr_ctx           context block)               ``agt_csr``, in the small build and at
                                                   ``BUILD=layout`` (35,763 cells, ``syn/pnr.sh``)
====================  ===========================  =======================================================

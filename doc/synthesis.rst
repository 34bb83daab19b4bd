Synthesis and timing
====================

We synthesize with the stock OpenROAD-flow-scripts Yosys script for ASAP7 and
time the netlist at the slow corner (WC) with a 2.5 ns clock. Every run, in
synthesis and in layout, uses one configuration, ``syn/config.mk``, and one
constraint file, ``syn/constraint.sdc``. The small build is synthesized whole.
The full build is too large to synthesize in one run on our machines, so its
units are synthesized one by one, and layout goes unit by unit, or submodule
by submodule above 40,000 cells. No netlist, layout or report is committed.

Synthesis flow
--------------

The design is read by the slang frontend with ``SYNTHESIS`` and
``AGT_ASAP7_MACROS`` defined, synthesized hierarchically (modules above 1,000
NAND2 gates are kept) and mapped with ``SYNTH_ARGS = -noabc`` and ABC's area
script. The timing step links the netlist in OpenROAD, builds buffer trees
for high fanout with ``repair_design -pre_placement``, switches off recovery
and removal checks on the still unbuffered reset, and reports with OpenSTA.
Only data pins are timed before placement, and wires have no load. The
flip-flop mapping puts an unbuffered inverter on every register output, which
ABC never sees, so a run without buffer trees shows stages of over a
nanosecond that are fanout and not logic depth.

The Barrett multiplier ``agt_mulred`` and the digit product
``agt_bconv_prod`` are synthesized and timed once, as one lane each with ABC's
speed script, and are black boxes in every other run. Their lanes are
identical, and a run with all of them (44 Barrett lanes in the small build and
164 in the full one, about 23,500 cells each) does not finish in reasonable
time. ``agt_bconv_mac`` builds each 36 x 36 product from four digit products
and ``agt_bconv_red`` uses twelve per position, 1,024 and 768 in the full
build, with the same register stages as inline products would have.

For timing, each black box is replaced by a register shell written by
``syn/shell.py``. One library flip-flop on ``clk_i`` drives each output bit
and one ends each data input bit. Every lane registers its outputs, so the
paths out of a box start as they do in the real lane, and a path into a box
is timed up to its boundary. The logic inside a lane is timed only in the
lane's own run.

RAM macros
~~~~~~~~~~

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
stay in flip-flops. The FIFOs of ``agt_twid``, ``agt_perm`` and
``agt_perm_auto``'s write side are ``agt_ram_fifo``, a FIFO whose entries wait
in ``agt_ram_1r1w`` and whose head is read ahead into the RAM's output
register. An entry shows two cycles after its push instead of one, so these
FIFOs have one entry more than a register FIFO would need. The count includes
the head, so a push never writes the address that is being read.

Two arrays over 4,096 bits stay in flip-flops, and ``syn/report.py`` lists
every such array per run:

* the factors of the two group banks of ``agt_bconv`` (``factor_q``,
  2 x 6912), which the range check reads as every input of one output in a
  cycle while the MAC array reads one input of every output, so a register
  file with one read port cannot hold them without a second copy;
* the working power array of ``agt_twid_derive`` (``power_q``, 128 x 36 in
  the full build), which three derivation lanes read and write at any index
  in one cycle.

``SYNTH_MEMORY_MAX_BITS`` is 65,536 so that these pass the flow's check.

The macros have no simulation models in the platform, so ``syn/models`` holds
behavioural ones. ``python3 -m pytest syn/models`` runs the macro view
against a Python array for three grids, one per shape, with random reads and
writes that never meet on one address in one cycle. The fake Liberty files do
not say what a read returns when it meets a write, so no test relies on it.

Running
~~~~~~~

``make synth`` runs ``syn/run.sh DESIGN BUILD`` for each run of
``SYNTH_RUNS`` in the Makefile, ``SYNTH_JOBS`` at a time, each under an
address-space cap of 7 GB (``SYNTH_MEMORY_CAP``) so that ABC fails on its own
rather than take the machine's memory. It then runs ``syn/report.py``, which
prints the tables and fails with the reason when a report, a section or a
line is missing or not understood. A run works in
``build/syn_<build>_<design>``, outside the flow's own tree. The longest
unit runs (``agt_strm`` and ``agt_perm_auto``) take about two hours, and no
run has needed more than 5.6 GB.

.. code-block:: sh

   syn/run.sh agt_top small
   prlimit --as=7000000000 syn/run.sh agt_strm full
   python3 syn/report.py build/syn_small_agt_top build/syn_full_agt_strm

``RTL_HOME`` points a run at another copy of ``rtl/``. ``ABC_AREA=0`` selects
ABC's speed script, and ``SYN_THROUGH=name=pattern`` adds the worst path
through the matching hierarchical pins to the report. OpenROAD then keeps the
netlist's hierarchy, a kept module is named after its instance path (such as
``*u_rd/dm_ready_o*``), and a pattern that matches no pin stops the run
before the long reports. ``SYN_BLACK_BOXES`` adds module name patterns to
the black boxes. ``syn/config.mk`` sets it for ``agt_ntt`` and
``agt_ntt_ring`` (``agt_ntt_bfly*``), ``agt_spad`` (``agt_spad_bank*``),
``agt_bconv`` (``agt_bconv_mac*`` and ``agt_bconv_red*``) and the full
``agt_top`` (its eleven units). Make expands a ``$`` in the variable, so a
unit below ``agt_top`` is named with ``?`` in its place:

.. code-block:: sh

   units="csr param cmd strm spad ntt twid perm alu perm_auto bconv"
   SYN_BLACK_BOXES="$(printf 'agt_%s?agt_top* ' $units)" syn/run.sh agt_top small

``make synth-unit`` takes the butterfly and twiddle lanes through placement
and clock tree synthesis from ``syn/unit/config.mk`` (``syn/unit/run.sh
<unit> cts``).

Constraints
-----------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Constraint
     - Reason
   * - One clock ``clk_i`` of 2.5 ns
     - The requirements give one 400 MHz clock for the datapath, AXI and
       APB.
   * - 500 ps maximum delay on every input and output
     - Most unit ports are registered on one side or the other, so 500 ps
       stands for the neighbour's clock-to-output or setup and wire, and
       leaves the rest of the cycle to the unit.
   * - A split of the cycle on the ports of combinational handshakes
     - A ready that follows its valid within the cycle has no register at
       either boundary, so both sides share one cycle (section
       Combinational handshakes).
   * - 50 ps minimum delay on every input and output, the reset included
     - It stands for a launching register's clock-to-output time and wire,
       less the skew between the two registers.
   * - The reset is a false path up to clock tree synthesis
     - Synthesis and placement see the asynchronous reset as one unbuffered
       net. ``syn/pnr_cts.tcl`` removes the exception before clock tree
       synthesis, so the repair after it and every later report time the
       reset as recovery and removal against the propagated clock. This is
       the only timing exception.
   * - From clock tree synthesis on, input and output delays are counted
       from the clock pin of the first edge-triggered register
     - In the whole chip each input of a unit comes from a register on the
       same clock tree, and each output goes to one, so the launch clock of
       an input and the capture clock of an output arrive with about the
       insertion delay of the design's own registers. Counted from the ideal
       edge, every input hold and reset removal check would lose the whole
       insertion delay (over 120 ps at WC in the small stream units), and so
       would every setup check into an output, which a feedthrough budget of
       100 ps cannot carry. OpenSTA keeps one reference pin for both delays
       of a port, so every budget file passes ``{*}$port_reference`` on each
       delay it sets. Read by the constraint file, it is empty; the post-CTS
       script sets it to the register's clock pin.

Combinational handshakes
~~~~~~~~~~~~~~~~~~~~~~~~

Some handshakes between units answer a valid with a ready in the same cycle.
The scratchpad's ready is the grant of ``agt_rr_arb`` over the valids, for
example, and the client uses that grant in logic before its own register. Such
a path starts at a register in the client, runs through the provider and ends
at a register in the client, with no register at either boundary. With 500 ps
on both sides, each unit's run would assume it had most of the cycle, and
neither run could fail on the handshake.

Each design that has such ports gets a budget file,
``syn/budgets/<design>.tcl``. ``syn/config.mk`` names it as
``PORT_BUDGET_FILE``, the constraint file sources it after the default
delays, and ``syn/pnr_cts.tcl`` sources it again when it moves the port
delays to a register's clock pin. The client's file carries the same split
under the client's port names. Designs without a budget file keep the
defaults. The minimum delays stay at 50 ps, because a register launches
every one of these paths.

.. list-table:: Combinational paths at unit ports
   :header-rows: 1
   :widths: 22 50 28

   * - Handshake
     - Path in the provider
     - Other side
   * - Scratchpad requests
     - ``agt_spad`` ``rd_req_valid_i`` to ``rd_req_ready_o`` and
       ``wr_req_valid_i`` to ``wr_req_ready_o``
     - ``agt_strm``, ``agt_perm``, ``agt_alu`` (``agt_alu_fetch``),
       ``agt_perm_auto``, ``agt_bconv``
   * - NTT reads and write headers
     - ``agt_perm`` ``cmd_valid_i`` and ``whdr_valid_i`` on to the
       scratchpad valids, the scratchpad grants back to ``cmd_ready_o``,
       ``whdr_ready_o`` and ``slot_free_o``, and ``cmd_i`` and ``whdr_i`` on
       to ``rd_req_o`` and ``wr_req_o``
     - ``agt_ntt`` and ``agt_spad``
   * - Tasks
     - ``task_valid_i`` to ``task_ready_o`` in ``agt_ntt``, ``agt_alu``,
       ``agt_perm_auto`` and ``agt_bconv`` (``agt_bconv_intake``), ``task_i``
       to ``task_ready_o`` in ``agt_strm``
     - ``agt_cmd``
   * - Ring blocks and twiddle sets
     - ``agt_ntt`` (``agt_ntt_ring``) ``blk_valid_i``, ``blk_info_i`` and
       ``set_valid_i`` to ``blk_ready_o`` and ``set_ready_o``
     - ``agt_perm``, ``agt_twid``
   * - Twiddle order and jobs
     - ``agt_ntt`` ``order_valid_i`` and ``order_i`` to ``order_ready_o``,
       ``agt_twid`` ``job_i`` to ``job_ready_o``
     - ``agt_twid``, ``agt_ntt``
   * - Streams
     - ``agt_strm`` ``open_valid_i`` and ``open_i`` to ``open_ready_o``,
       ``pull_valid_i`` and ``pull_i`` to ``vector_valid_o``, ``wr_vec_i``
       and ``job_abort_i`` to ``wr_vec_ready_o``
     - ``agt_cmd``, ``agt_alu``
   * - Slot acquire and write-back response
     - ``agt_cmd`` ``ctx_cfg_i``, ``kill_valid_i``, ``kill_ctx_i`` and
       ``slot_info_i`` to ``acquire_valid_o``, ``ctx_cfg_i`` to
       ``swb_rsp_ready_o``
     - ``agt_csr`` and ``agt_param`` drive the inputs, ``agt_param`` and
       ``agt_strm`` take the outputs

An ordinary handshake is split three ways. The client's valid and its payload
reach the boundary by 600 ps, the provider has 1,000 ps for its ready, and the
client sees the ready at 1,700 ps, 100 ps later for wire and clock
uncertainty, which leaves it 800 ps. In the files this is an input delay of
600 ps and an output delay of 900 ps on the provider, and an output delay of
1,900 ps and an input delay of 1,700 ps on the client.

The NTT unit's scratchpad requests cross ``agt_perm`` twice in one cycle, so
the scratchpad handshake is split along that chain instead, from the small
build's figures. Its write header valid comes out of a FIFO read at about
975 ps. The chain has no separate allowance for wire and clock uncertainty,
so the slack left in its steps, at least 460 ps in all, has to cover them.
The full build's ``agt_perm`` takes 212 ps to return the grant on
``slot_free_o``, which is why that step has 250 ps.
The other scratchpad clients send their valids by 1,150 ps and see the grant
at 1,850 ps, so they keep 650 ps.

=========================================  ===================  ============  =============
Step of the NTT chain                      Budget               Used (small)  Slack (small)
=========================================  ===================  ============  =============
``agt_ntt`` valid out (``whdr_valid_o``)   by 1,050 ps          975 ps        +75 ps
``agt_perm`` passes it on (read, write)    100 ps, by 1,150 ps  60, 23 ps     +40, +77 ps
``agt_spad`` grant (read, write)           600 ps, by 1,750 ps  156, 116 ps   +444, +484 ps
``agt_perm`` returns it (``slot_free_o``)  250 ps, by 2,000 ps  154 ps        +96 ps
``agt_ntt`` uses it (``cmd_ready_i``)      500 ps               323 ps        +177 ps
=========================================  ===================  ============  =============

Addresses and headers are not part of the handshake, but they pass through
``agt_perm`` in the same cycle. ``agt_ntt`` sends ``cmd_o`` and ``whdr_o`` by
1,600 ps, ``agt_perm`` hands them on by 1,760 ps, and ``agt_spad`` takes
every client's ``rd_req_i`` and ``wr_req_i`` at 1,760 ps. The full build's
``agt_spad`` needs 590 ps from a request through its select to the partition
compare of a bank (``rd1_bank_ok_q`` and ``wr1_bank_ok_q``), which leaves
+123.5 ps on the read side and +124.0 ps on the write side. The compare
results are registered one bit per bank, and the AND of all banks is taken in
the next cycle, where the bank enables and the fault flags use it.

Three ports leave the ordinary split because their measured arrival does
not fit it. ``agt_cmd``'s ``open_o`` arrives at about 640 ps and ``agt_alu``'s
``pull_o`` at about 600 ps, so both are sent by 700 ps and ``agt_strm`` takes
them then. ``agt_cmd``'s ``job_abort_o`` comes from a register at 290 ps, and
``agt_strm``'s load streams need the time, so it is sent by 400 ps.

Every design with a budget file was synthesized and timed on the small build
with its final budgets, at the slow corner before placement, and so were the
full build's ``agt_spad``, ``agt_perm``, ``agt_alu_fetch`` and ``agt_param``. Both ``agt_param`` rows are
of commit 8d6437f. The Run column is the run's worst slack in
picoseconds, and the last column is the tightest path that starts or ends at
a budgeted port. The return step of the
NTT chain grew from 200 to 250 ps and the request payload moved from 1,800 to
1,760 ps after the small runs, and their figures here are moved by the same
amounts. The ``agt_csr`` rows of both builds are of commit 0e19e7b and the
``agt_spad`` rows are of the RTL of commit 61f7914, and all four were timed
with the present budgets, so they are not moved.

====================  ======  ==============================================  ======
Design                Run     Tightest budgeted path                          Slack
====================  ======  ==============================================  ======
agt_spad              +243.4  ``rd_req_i[212]`` to ``rd1_bank_ok_q[0]``        +243.4
agt_perm              +39.5   ``cmd_valid_i`` to ``rd_req_valid_o``           +39.5
agt_ntt               +65.5   ``rd_q[14]`` to ``cmd_o[81]``                   +65.5
agt_twid              +421.6  ``set_ready_i`` to ``u_sets.count_o[3]``        +429
agt_bconv             +176.9  ``wr_req_ready_i`` to the write buffer          +176.9
agt_alu               +97.8   ``u_fetch/head_q[0]`` to ``pull_o[6]``          +97.8
agt_perm_auto         +60.2   ``wr_req_ready_i`` to ``s_used_q[5]``           +60.2
agt_strm              +116.1  ``wr_req_ready_i`` to the unpack gearbox        +116.1
agt_cmd               +100.5  ``u_seq/state_q`` to ``job_abort_o[0]``         +100.5
agt_param             +79.5   ``acquire_valid_i`` to ``g_slot[1].epoch[10]``  +79.5
agt_csr               +458.5  ``u_ctx/clear_ctx_o[0]`` to ``kill_ctx_o[0]``   +458.5
agt_ntt_ring          +244.0  ``slot_free_i`` to ``credit_q[4]``              +244.0
agt_bconv_intake      +750.5  ``task_valid_i[1]`` to ``task_ready_o[1]``      +750.5
agt_alu_fetch         +98.7   ``head_q[0]`` to ``pull_o[6]``                  +98.7
agt_spad (full)       +123.5  ``rd_req_i[838]`` to ``rd1_bank_ok_q[59]``       +123.5
agt_perm (full)       +37.9   ``wr_req_ready_i`` to ``slot_free_o``           +37.9
agt_alu_fetch (full)  +75.9   ``head_q[0]`` to ``pull_o[3]``                  +75.9
agt_param (full)      +145.7  ``acquire_valid_i`` to ``g_slot[1].epoch[9]``   +145.7
====================  ======  ==============================================  ======

Submodules of agt_csr, agt_ntt, agt_twid, agt_perm, agt_perm_auto and agt_spad
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The layout runs of these submodules take their budgets from the parent unit
timed with the submodule as a register shell, or kept as a module of its own
where it has no clock, so each input gets the arrival measured at its pins and
each output the time its consumer needs after them, with a few percent of
margin. A port that is also a port of the unit keeps the unit's figure. Delays
are maximum delays in picoseconds, and every minimum delay is 50 ps.

.. list-table:: Combinational paths of submodules
   :header-rows: 1
   :widths: 16 30 18 16 20

   * - Design
     - Path
     - Input budget
     - Output budget
     - Drives and takes it
   * - ``agt_csr_ctx``
     - access fields and ``ctx_state_i`` to ``access_err_o``,
       ``access_ram_o``, ``access_rdata_o`` and ``ram_rdata_o``,
       ``ctx_event_valid_i`` to ``ram_read_ready_o``
     - 350 (access), 500 (state, events)
     - 400
     - the APB sequencer of ``agt_csr``, and ``agt_cmd``
   * - ``agt_ntt_addr``
     - every input to ``req_o``
     - ``pass_i`` 600 (small) or 410 (full), ``job_i`` and ``base_i`` 400,
       ``log_n_i`` 350, ``group_i`` and ``index_i`` 150
     - 900
     - sequencers of ``agt_ntt``, and ``agt_perm`` through ``cmd_o`` and
       ``whdr_o``
   * - ``agt_twid_seed``
     - ``log_n_i``, ``high_bits_i`` and ``roots_i`` to ``b_o``, ``run_i`` to
       ``ready_o``
     - 350, 640, 520 and 350
     - ``b_o`` 100, ``ready_o`` 620
     - set generator of ``agt_twid``, and the seed lane's operand register
   * - ``agt_twid_derive``
     - ``lane_free_i`` and the lane results to ``a_o``, ``b_o``,
       ``issue_o``, ``side_o`` and ``slot_o``, ``bulk_free_i`` to
       ``bulk_issue_o``, ``bulk_valid_o`` and ``issue_o``
     - ``lane_free_i`` 850 (small) or 150 (full), results and
       ``bulk_free_i`` 150
     - ``bulk_issue_o`` 420, ``a_o``, ``b_o`` and the bulk operands 160,
       the rest 150
     - set generator and lane operand registers of ``agt_twid``
   * - ``agt_perm_lanes``
     - ``map_i`` and ``blk_i`` to ``blk_o``
     - 200 and 550
     - 300
     - gather buffer and output FIFO of ``agt_perm``, the ring's exit register
       and the scatter buffer
   * - ``agt_spad_rotate``
     - ``data_i`` and ``amount_i`` to ``data_o``
     - 1,870
     - 100
     - the granted write request of ``agt_spad`` and its write register
   * - ``agt_perm_auto_addr``
     - every input to ``addr_o``, ``rot_o`` and ``span_o``
     - ``kind_i`` and ``base_i`` 640, ``log_n_i`` 350, ``index_i`` 150
     - 100, ``span_o`` 330
     - read sequencer of ``agt_perm_auto`` and write sequencer of
       ``agt_perm_auto_wr``, and their request registers
   * - ``agt_perm_auto_intake``
     - ``task_valid_i`` to ``task_ready_o``
     - 600
     - 900
     - ``agt_cmd``
   * - ``agt_perm_auto_wr``
     - ``ctx_i`` and ``wr_req_ready_i`` to ``finish_o``, ``wr_req_ready_i``
       to ``issue_o``
     - 150 and 1,850
     - ``finish_o`` 250, ``issue_o`` 360
     - the intake's registers and ``agt_spad``, and the intake and the read
       side's credit counter

A few registered ports get a budget as well, because their neighbour is
further from the edge than the default says. The intake takes ``finish_i``
at 2,250 ps, the seed takes ``step_i`` at 940 ps, and the derivation takes
its table read address at 900 ps (slot) and 810 ps (chunk). ``agt_csr_ctx``'s
configuration and kill outputs keep the 1,900 ps of ``agt_csr``, and the write
side's request ports keep the figures of ``agt_perm_auto``.

Two budgets differ by build, and the file tells the build by the width of a
port. The small build's ``pass_info`` is deeper, so the pass fields reach
``agt_ntt_addr`` at 551 ps against 376 ps, while the full build's 64 banks
make the generator itself deeper (1,173 ps against 934 ps). The full build's
derivation lanes are never borrowed, so ``lane_free_i`` is constant there.

The Barrett lanes multiply their operands in their first stage and need
1,496 ps after their ports (``agt_mulred``), which leaves no time for the
seed, the derivation or the lane select in front of them. Every lane of
``agt_twid`` therefore takes its operands, valid bit, side-band and slot
from a register, and the lane's run assumes them at 500 ps. The seed and
derivation figures above come from ``agt_twid`` of both builds with the two
submodules as register shells, as in
``SYN_BLACK_BOXES="agt_twid_seed* agt_twid_derive*" syn/run.sh agt_twid small``,
whose own paths keep +402.2 ps (small) and +420.2 ps (full). The bulk issue
selects the operands of 10 or 32 lanes and needs 397 ps after its port. The
other outputs need at most 149 ps.

The table gives the worst slack of each run with its budget file, at the slow
corner before placement.

====================  ======  =======  ==================================================  =======
Design                Build   Run      Tightest budgeted path                              Slack
====================  ======  =======  ==================================================  =======
agt_csr_ctx           small   +458.5   ``doorbell_o[16]`` register to ``kill_ctx_o[0]``    +458.5
agt_csr_ctx           layout  +458.5   ``doorbell_o[16]`` register to ``kill_ctx_o[0]``    +458.5
agt_ntt_addr          small   +66.0    ``pass_i[0]`` to ``req_o[42]``                      +66.0
agt_ntt_addr          full    +17.3    ``pass_i[5]`` to ``req_o[718]``                     +17.3
agt_twid_seed         small   +1184.8  ``high_bits_i[0]`` to ``b_o[29]``                   +1184.8
agt_twid_seed         full    +1095.4  ``high_bits_i[1]`` to ``b_o[10]``                   +1095.4
agt_twid_derive       small   +731.5   ``lane_free_i`` to ``a_o[30]``                      +731.5
agt_twid_derive       full    +973.8   ``result_index_i[6]`` to ``a_o[22]``                +1110.3
agt_perm_lanes        small   +1508.0  ``blk_i[195]`` to ``blk_o[735]``                    +1508.0
agt_spad_rotate       small   +210.2   ``amount_i[0]`` to ``data_o[1136]``                 +210.2
agt_perm_auto_addr    small   +760.2   ``kind_i[1]`` to ``addr_o[180]``                    +760.2
agt_perm_auto_addr    full    +769.8   ``kind_i[1]`` to ``addr_o[426]``                    +769.8
agt_perm_auto_intake  small   +186.1   ``finish_i`` to ``ctx_valid_q[0]``                  +186.1
agt_perm_auto_intake  full    +143.4   ``finish_i`` to ``ctx_ready_q[0]``                  +143.4
agt_perm_auto_wr      small   +16.2    ``wr_req_ready_i`` to ``issue_o``                   +16.2
agt_perm_auto_wr      full    +21.4    ``wr_req_ready_i`` to ``issue_o``                   +21.4
====================  ======  =======  ==================================================  =======

The access paths of ``agt_csr_ctx`` keep at least +1,223 ps. The full
derivation's worst path runs from its slot register to the bulk side-band
(``bulk_side_o``), which keeps the default budget. The write
side's grant to issue step leaves little, because the grant arrives at 1,850 ps and the credit counter
needs 348 ps.

Stream unit submodules
^^^^^^^^^^^^^^^^^^^^^^

Inside ``agt_strm`` the submodules meet each other within the cycle in three
places. The read port's lookup grants the load streams, the read engines,
the prefetcher and the descriptor fetch after the write port's slot drops
and write hits of the same cycle. ``agt_strm_ctrl`` routes tasks and grants
completions, and ``agt_strm_share`` answers a read stream opening. We
synthesized each of these submodules and the neighbours they meet in both
builds and set each port from the slower build's figure, so one file serves
both. ``agt_strm_rpool`` was not run on its own. Its part of the open ready
path is one gate and the unit's select on the write bit, and the share's
file leaves it 60 ps.

Each chain inside the unit keeps about 100 ps for wire, 50 ps at each
boundary. A chain that ends at a port of ``agt_strm`` takes that port's
figure from the unit's file, whose split already holds the allowance, and
the AXI ports keep the 500 ps that ``agt_strm`` and ``agt_top`` assume.
Register outputs that a sibling uses in such a chain (the stream states,
the slot state, the prefetch requests and the slot limits) are held to
400 or 450 ps, so that the 500 ps on the sibling's input is true. In the
table, the input column is the input delay and the output column the time
by which the output must be valid, which is the period less its output
delay.

.. list-table:: Combinational paths at the ports of the stream submodules
   :header-rows: 1
   :widths: 16 36 10 10 28

   * - Design
     - Path
     - Input (ps)
     - Output by (ps)
     - Driven by, taken by
   * - ``agt_strm_ctrl``
     - ``task_valid_i`` and ``task_i`` to ``task_ready_o``
     - 600
     - 1,600
     - ``agt_cmd`` through the unit's ports
   * - ``agt_strm_ctrl``
     - the tasks, ``load_ready_i`` and ``store_idle_i`` to ``load_start_o``
       and ``store_start_o``
     - 600, 500
     - 1,000
     - streams' state registers, taken by the streams at 1,050
   * - ``agt_strm_ctrl``
     - ``done_ready_i`` and the completion valids to ``load_done_ready_o``
       and ``store_done_ready_o``
     - 500
     - 1,000
     - unit port and stream registers, taken by the streams at 1,050 and
       by ``agt_strm_share`` at 1,100
   * - ``agt_strm_load``
     - ``job_abort_i``, ``boost_i``, ``admit_i`` and ``narrow_i`` to
       ``dm_valid_o``
     - 400, 500
     - 750
     - unit port and ``agt_strm_share``, taken by the read ports at 800
   * - ``agt_strm_load``
     - ``job_abort_i``, ``landed_i`` and ``err_i`` to ``win_valid_o``
     - 400, 500
     - 1,050
     - unit port and read ports, taken by ``agt_strm_unpack``
   * - ``agt_strm_rstream``
     - ``job_abort_i``, ``job_end_valid_i`` and ``job_end_i`` to
       ``dm_valid_o``
     - 400, 500
     - 750
     - unit ports, taken by the read ports at 800
   * - ``agt_strm_rstream``
     - ``job_abort_i``, ``landed_i`` and ``err_i`` to ``head_valid_o``
     - 400, 500
     - 900
     - unit port and read ports, taken by the pull ports of
       ``agt_strm_rpool``
   * - ``agt_strm_rd_port``
     - every request, drop, write hit and job input to ``dm_ready_o``,
       ``dm_slot_valid_o``, ``dm_slot_o``, ``pf_ready_o`` and
       ``miss_valid_o``
     - 400 to 1,200
     - 1,920, 1,905, 2,070, 2,070, 1,950
     - streams, prefetcher and write port, taken by the streams at 1,970,
       1,955 and 2,120 and by the prefetcher at 2,120 and 2,000
   * - ``agt_strm_rd_port``
     - ``df_ar_valid_i``, ``ar_ready_i``, ``df_raw_hit_i``, the drops and
       the job inputs to ``df_ar_ready_o``
     - 400 to 1,200
     - 2,050
     - ``agt_strm_dfetch`` and the AR channel, taken by ``agt_strm_dfetch``
   * - ``agt_strm_rd_port``
     - ``df_ar_i`` to ``df_raw_blk_o``
     - 500
     - 550
     - ``agt_strm_dfetch``, taken by the write port at 600
   * - ``agt_strm_wr_port``
     - ``q_blk_i`` and ``job_abort_i`` to ``q_hit_o``
     - 600, 400
     - 1,150
     - read port and unit port, taken by the read port at 1,200
   * - ``agt_strm_wr_port``
     - ``job_abort_i`` to ``wdrop_valid_o`` and ``skip_valid_o``
     - 400
     - 700, 650
     - unit port, taken by the read port at 750 and by the streams at 700
       and 750
   * - ``agt_strm_wr_port``
     - ``b_valid_i`` and ``b_i`` to the B outputs and ``swb_done_valid_o``
     - 500
     - 1,000
     - B channel, taken by the streams, the read port and
       ``agt_strm_swb`` at 1,050 to 1,100
   * - ``agt_strm_store``
     - ``job_abort_i`` to ``pack_valid_o``
     - 400
     - 600
     - unit port, taken by ``agt_strm_pack``
   * - ``agt_strm_pf``
     - ``miss_valid_i`` and ``mode_i`` to ``drop_o``, ``job_abort_i`` and
       ``job_end_valid_i`` to ``hit_degree_o``
     - 2,000, 500, 400
     - 2,400
     - read port and unit ports, read only by testbenches
   * - ``agt_strm_share``
     - the caps, stream states and the opening to ``open_room_o``
     - 420 to 750
     - 1,540
     - read engines, load streams and ``agt_cmd``, taken by
       ``agt_strm_rpool`` for ``open_ready_o``
   * - ``agt_strm_wstream``
     - ``open_i`` to ``open_ready_o``, ``vec_i`` and ``srow_ready_i`` to
       ``vec_ready_o``
     - 700, 600, 950
     - 1,540, 1,600
     - ``agt_cmd``, ``agt_alu`` and ``agt_strm_pack``, taken by
       ``agt_cmd`` and ``agt_alu``

``agt_strm_dfetch`` and ``agt_strm_swb`` have no such path, but their files
take the read port's AR ready at 2,100 ps, the write ports' B responses at
1,050 ps and ``agt_cmd``'s response ready at 1,700 ps, as the unit's file
gives it.

The read port once ran the write port's AW straight into its lookup: the
dropped block (out of the write port at 691 ps) was compared with every slot
tag on the way to ``dm_ready_o``, and the load stream then needs 505 ps from
``dm_ready_i`` to its request state. The full build's chain came to about
2,510 ps before any wire. Lookup now holds for the cycle of an AW instead
(Memory streaming document, section Lookup pipeline), so only ``wdrop_valid_i``
reaches the grants, and the block compare goes to the slot state alone.
The engine caps of ``agt_strm_share`` reach ``open_room_o`` from a register
for the same reason (section Timing structures).

================  =====  ======  ======================================================  ======
Design            Build  Run     Tightest budgeted path                                  Slack
================  =====  ======  ======================================================  ======
agt_strm_ctrl     small  +102.3  ``load_done_valid_i[0]`` to ``store_done_ready_o[0]``   +102.3
agt_strm_ctrl     full   +109.4  ``store_done_valid_i[1]`` to ``store_done_ready_o[2]``  +109.4
agt_strm_load     small  +80.5   ``state_q[0]`` to ``ready_o``                           +80.5
agt_strm_load     full   +25.1   ``dm_slot_valid_i[0]`` to ``have_q[84]``                +25.1
agt_strm_rstream  small  +37.0   ``state_q[2]`` to ``cap_o[0]``                          +37.0
agt_strm_rstream  full   +84.6   ``state_q[1]`` to ``cap_o[0]``                          +84.6
agt_strm_rd_port  small  +28.6   ``df_ar_i[35]`` to ``df_raw_blk_o[0]``                  +28.6
agt_strm_rd_port  full   +28.6   ``df_ar_i[35]`` to ``df_raw_blk_o[0]``                  +28.6
agt_strm_wr_port  small  +26.2   ``wt_valid_q[7]`` to ``wdrop_blk_o[36]``                +26.2
agt_strm_wr_port  full   +28.9   ``wt_valid_q[5]`` to ``wdrop_blk_o[35]``                +28.9
agt_strm_store    small  +97.8   ``job_abort_i[0]`` to ``pack_valid_o``                  +97.8
agt_strm_store    full   +86.5   ``job_abort_i[0]`` to ``pack_valid_o``                  +86.5
agt_strm_pf       small  +76.1   ``u_queue.rd_ptr_q[0]`` to ``pf_o[48]``                 +76.1
agt_strm_pf       full   +76.2   ``u_queue.rd_ptr_q[0]`` to ``pf_o[238]``                +76.2
agt_strm_share    small  +211.6  ``boost_owner_q`` to ``boost_o[1]``                     +211.6
agt_strm_share    full   +177.9  ``admit_o[3]`` register to ``admit_o[3]``               +177.9
agt_strm_wstream  small  +56.1   ``run_entry_q[1]`` to ``srun_stop_o``                   +56.1
agt_strm_dfetch   small  +117.0  ``issue_ptr_q[0]`` to ``ar_o[64]``                      +117.0
agt_strm_dfetch   full   +94.9   ``issue_ptr_q[0]`` to ``ar_o[59]``                      +94.9
agt_strm_swb      small  +736.3  ``rsp_ready_i`` to ``state_q[3]``                       +736.3
agt_strm_swb      full   +709.5  ``rsp_ready_i`` to ``state_q[3]``                       +709.5
================  =====  ======  ======================================================  ======

These runs are pre-placement at the slow corner, with every port set by the
files above. The read port and share rows are of the RTL with the lookup
hold and the registered cap sum. The streams read ``landed_o`` late in the
cycle, so the read port hides the slot in allocate with a one-hot register of
that slot (``al_fill_q``). Decoding ``al_slot_q`` behind ``al_alloc_q`` would
put the buffer tree of ``al_alloc_q``, which fans out to most of the slot
logic, in front of the output. ``landed_o`` keeps 270.1 ps in the small build
and 236.5 ps in the full build (``make synth`` with ``SYNTH_RUNS`` set to the
two read port runs and ``SYN_THROUGH=landed=landed_o*``). The worst path of
both builds is the descriptor block feedthrough, one buffer between
``df_ar_i`` and ``df_raw_blk_o``, whose budgets leave it 50 ps.

Submodules of agt_cmd
^^^^^^^^^^^^^^^^^^^^^

The command unit is laid out as its submodules, and most of them answer a
sibling within the cycle, so each of those has a budget file of its own. We
took the figures from pre-placement runs of every submodule and of the whole
``agt_cmd``, timed through its submodule boundaries, at the slow corner. A
port that is also one of ``agt_cmd``'s keeps the figure of ``agt_cmd``'s
file, or 500 ps where that file gives none. Where a signal goes from one
budgeted submodule to another, the driver's output delay and the receiver's
input delay add up to at least the period, so a chain closes in one cycle
when every run along it does. That is why the files also budget some
registered ports, such as the slot state of ``agt_cmd_seq_slots`` and the
opening registers of ``agt_ksw_pass``. The table lists the combinational
paths with their delays in picoseconds.

.. list-table:: Combinational paths of the agt_cmd submodules
   :header-rows: 1
   :widths: 16 30 18 18 18

   * - Design
     - Paths
     - Input delay
     - Output delay
     - Driven by, taken by
   * - ``agt_cmd_ring``
     - ``ctx_cfg_i`` to ``ctx_ready_o`` and ``finish_ready_o``
     - 600
     - 1,450 (``ctx_ready_o``), 1,000 (``finish_ready_o``)
     - ``agt_cmd``'s input, ``agt_cmd_disp`` and ``agt_cmd_end``
   * - ``agt_cmd_disp``
     - configuration, slot, kill, ``ctx_ready_i``, ``job_free_i``,
       ``alloc_fit_i`` and ``alloc_base_i`` to the issue outputs
       (``start_o``, ``acquire_valid_o``, ``dispatch_valid_o``,
       ``alloc_valid_o``, ``alloc_job_o``, ``job_o``)
     - 600 (unit ports), 1,050 (``ctx_ready_i``), 250 (``job_free_i``),
       1,350 (``alloc_fit_i``), 1,150 (``alloc_base_i``)
     - 900 (``acquire_valid_o``), 600 (``start_o``), 650
       (``dispatch_valid_o``), 400 (others)
     - ``agt_cmd_ring``, ``agt_cmd_alloc`` and the sequencers, and the
       same back, with ``agt_param`` for the acquire
   * - ``agt_cmd_alloc``
     - ``pages_i``, ``align_i`` and ``free_valid_i`` to ``fit_o`` and
       ``base_o``
     - 200
     - 1,150 (``fit_o``), 1,350 (``base_o``)
     - request registers of ``agt_cmd_disp`` and the end pulse of
       ``agt_cmd_end``, ``agt_cmd_disp``
   * - ``agt_cmd_end``
     - end requests and ``swb_req_ready_i`` to ``end_gnt_o``, the write
       response and ``finish_ready_i`` to ``finish_o``, ``finish_valid_o``,
       ``finish_data_o`` and ``swb_rsp_ready_o``
     - 300 (sequencers), 500 (``agt_strm``), 1,500 (``finish_ready_i``)
     - 300 (``end_gnt_o``, ``finish_o``), 900 (others)
     - the sequencers, ``agt_strm`` and ``agt_cmd_ring``
   * - ``agt_cmd_const``
     - ``req_i`` and ``const_req_ready_i`` to ``gnt_o``,
       ``const_rsp_valid_i`` to ``rsp_valid_o``
     - 1,100 (``req_i``), 500 (``agt_param``)
     - 400 (``gnt_o``), 450 (``rsp_valid_o``)
     - ``agt_cmd_seq_const`` and ``agt_param``, the sequencers
   * - ``agt_cmd_open``
     - ``valid_i``, ``partial_i``, ``open_i`` and ``ready_i`` to
       ``valid_o``, ``open_o`` and ``ready_o``
     - 200, 150 (``partial_i``), 1,700 (``ready_i``)
     - 1,900 (``valid_o``), 1,800 (``open_o``), 600 (``ready_o``)
     - opening registers of ``agt_ksw_pass``, ``agt_strm``
   * - ``agt_cmd_plan``
     - ``job_i`` and ``phase_i`` to ``log_rows_o``, ``next_phase_o``,
       ``overlap_o`` and ``start0_o``
     - 250
     - 750 (``log_rows_o``), 500 (``overlap_o``), 300 (others)
     - job and phase registers of ``agt_cmd_seq``, ``agt_cmd_seq_data``
       and ``agt_cmd_seq_fault``
   * - ``agt_ksw``
     - ``job_i``, the thread counts and the pass idle flags to
       ``step_ok_o``
     - 250 (``job_i``), 600 (counts), 300 (idle flags)
     - 700
     - compares in ``agt_cmd_seq`` and ``agt_ksw_pass``, the phase step of
       ``agt_cmd_seq_slots``, ``agt_ksw_pass`` and ``agt_ksw`` itself
   * - ``agt_ksw_pass``
     - ``pc_i`` to ``ready_o`` and ``pass_o``, ``abort_i`` to the fault
       outputs
     - 300
     - 1,850 (``ready_o``), 400 (``pass_o``), 500 (fault)
     - ``agt_cmd_seq_slots`` and ``agt_cmd_seq_fault``, ``agt_cmd_issue``
       through the thread readies
   * - ``agt_cmd_seq_slots``
     - ``running_i``, ``hold_i``, ``in_ring_i`` and ``count_i`` to
       ``go_o``, ``in_ring_i`` to ``new_slot_o``
     - 300 (``running_i``), 650, 700 (``in_ring_i``)
     - 550 (``go_o``), 1,050 (``new_slot_o``)
     - the phase plan of ``agt_cmd_plan`` or ``agt_ksw``,
       ``agt_cmd_seq_data`` and ``agt_ksw``
   * - ``agt_cmd_seq_const``
     - ``want_i``, the ring tails, ``limb_i`` and ``slot_i`` to
       ``const_req_o``, ``const_limb_o``, ``const_slot_o`` and ``pick_o``
     - 450 (``want_i``), 250
     - 1,400 (``const_req_o``), 300
     - ``agt_cmd_seq_slots``, ``agt_cmd_const``
   * - ``agt_cmd_issue``
     - thread readies, offered steps, ring tails and stream flags to
       ``issue_valid_o`` and ``issue_slot_o``
     - 1,000 (``ready_i``), 900 (``step_i``), 250
     - 400 (``issue_valid_o``), 750 (``issue_slot_o``)
     - ``agt_cmd_seq_slots`` and ``agt_ksw_pass`` through ``agt_cmd_seq``,
       the same back

Each design was then synthesized and timed with its budget file in both
builds, and every run meets its budget. The two tightest chains decide how
their submodules are built. In ``agt_cmd_issue`` the thread readies arrive at about 1,000 ps,
and the slot number must leave by 1,750 ps, because ``agt_cmd_seq`` then
selects the issued thread's step and ``agt_ksw_pass`` matches it to a pass
before registering the issue, which takes about 700 ps. The pick is
therefore searched in four groups in ring order (the input ring from its
tail, then from its first thread, and the same for the output ring), each
from its lowest thread, so the tails only shape masks and the search stays
a few gates deep. The slot number is encoded once and goes to the port, the
tag and the partial-sum owners. The payload selects the picked thread's
inputs with the one-hot pick instead, because a binary select of every
payload field would hang the slot number on a wide buffer tree. In
``agt_cmd_open`` the arbiter and the mux must hand ``open_o`` to
``agt_strm`` by 700 ps, so every input of the opening port
comes from a register of ``agt_ksw_pass``. The partial flag is one of them,
loaded from the same next pass table that the pass registers take, and an
assertion checks it against the pass state. Neither chain costs a cycle. The whole full-build
``agt_cmd`` timed with its own file has a worst slack of +52.7 ps, from that
flag's register to ``open_o``. The allocator's base
has no time left for wire between ``agt_cmd_alloc`` and ``agt_cmd_disp``
(the whole ``agt_cmd`` keeps 125 ps on it in the full build).

=================  =====  =======  ==================================================  =======
Design             Build  Run      Tightest budgeted path                              Slack
=================  =====  =======  ==================================================  =======
agt_cmd_ring       small  +177.6   ``dispatch_valid_i`` to ``ctx_q[746]``              +177.6
agt_cmd_ring       full   +80.0    ``dispatch_valid_i`` to ``ctx_q[1643]``             +80.0
agt_cmd_disp       small  +42.2    ``alloc_pages_o[0]`` register to port               +42.2
agt_cmd_disp       full   +24.4    ``alloc_base_i[4]`` to ``acquire_valid_o``          +24.4
agt_cmd_alloc      small  +104.0   ``alloc_valid_i`` to ``list_q[27]``                 +104.0
agt_cmd_alloc      full   +45.7    ``align_i[1]`` to ``base_o[10]``                    +45.7
agt_cmd_end        small  +78.6    ``finish_ready_i`` to ``swb_rsp_ready_o``           +78.6
agt_cmd_end        full   +78.6    ``finish_ready_i`` to ``swb_rsp_ready_o``           +78.6
agt_cmd_const      small  +206.9   ``slot_i[2]`` to the request register               +206.9
agt_cmd_const      full   +201.1   ``limb_i[6]`` to the request register               +201.1
agt_cmd_open       small  +154.5   ``ready_i`` to ``ready_o[0]``                       +154.5
agt_cmd_open       full   +40.1    ``valid_i[0]`` to ``open_o[32]``                    +40.1
agt_cmd_plan       small  +1251.7  ``job_i[351]`` to ``log_rows_o[3]``                 +1251.7
agt_cmd_plan       full   +1319.8  ``job_i[352]`` to ``log_rows_o[4]``                 +1319.8
agt_ksw            small  +134.5   ``advance_i`` to ``slice_q[7]``                     +134.5
agt_ksw            full   +150.4   ``next_first_q`` to ``prog_o[0]``                   +150.4
agt_ksw_pass       small  +58.4    ``open_valid_o`` register to port                   +58.4
agt_ksw_pass       full   +56.4    ``open_valid_o`` register to port                   +56.4
agt_cmd_seq_slots  small  +82.9    ``slot_o[514]`` register to port                    +82.9
agt_cmd_seq_slots  full   +82.9    ``slot_o[514]`` register to port                    +82.9
agt_cmd_seq_const  small  +122.6   ``const_rsp_valid_i`` to ``consts_o[364]``          +122.6
agt_cmd_seq_const  full   +181.7   ``const_gnt_i`` to ``fifo_q[32]``                   +181.7
agt_cmd_issue      small  +139.6   ``step_i[299]`` to ``issue_slot_o[3]``              +139.6
agt_cmd_issue      full   +31.1    ``ready_i[1]`` to ``issue_slot_o[3]``               +31.1
=================  =====  =======  ==================================================  =======

Checking for combinational ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make comb-ports`` runs ``syn/comb_ports.py`` over every design of
``SYNTH_RUNS`` and ``PNR_RUNS`` and every unit of both builds, two at a time
(``COMB_JOBS``). Yosys elaborates each design flat with its build's defines
and top parameters, as its run does, and the script follows each output bit
back through the cells to the input ports. It stops at registers and at
clocked RAM reads. The behavioural RAM is read instead of the macros, since
both register the read. Word-level cells are taken bit by bit where they are
bitwise, multiplexers or carry chains, and as every output on every input
otherwise. The clock and the reset are left out.

A design fails when one of its paths lacks a maximum and a minimum delay on
both ports in its budget file, when the budget file names a port the design
does not have, or when the design does not elaborate. The paths of every
design are written to ``build/comb_ports/report.txt``. Every one of the 126
designs passes. The check takes about six minutes with six jobs on a loaded
machine, and the full ``agt_top`` needs 4.5 GB. ``make ci`` runs it, so a
change that adds a combinational path without a budget fails CI.

Synthesis results
-----------------

Slack is at the slow corner in picoseconds before placement, area is the
Liberty cell area in square microns with the macros included, and the cells
include the macros but not the black boxes. Every run was read with
``syn/report.py``. Every whole unit but the full ``agt_strm`` was
synthesized and timed on the RTL of commit 2c704c2 (``agt_param`` on that of
commit 8d6437f), in both builds except for
``agt_perm_auto`` (full only), each with its budget file (section Combinational handshakes),
and so were ``agt_top``'s own logic, ``agt_ntt_ring`` and ``agt_alu_fetch``.
The ``agt_csr`` rows of both builds are of commit 0e19e7b, and the
``agt_spad`` rows are of the RTL of commit 61f7914. The runs went one at a
time through ``syn/run.sh`` on two cores under a 6 GB address-space cap.

=========================  =============================================  =========  =======  =========================  =====  ========================================================
Unit (build)               Way done                                       Cells      Area     Macros                     Slack  Worst path
=========================  =============================================  =========  =======  =========================  =====  ========================================================
agt_mulred (one lane)      alone, speed script                            23,524     3,039    none                       +628   ``a_i[0]`` to ``prod_part_q[0][71]``
agt_bconv_prod (one lane)  alone, speed script                            1,975      244      none                       +877   ``b_i[4]`` to ``prod_o[33]``
agt_ntt_bfly (one lane)    alone, speed script, Barrett lane boxed        3,783      558      none                       +594   ``b_i[0]`` to ``pre_diff_q[4]``
agt_top (full)             own logic, units boxed                         16         1        none (in the units)        +1941  ``u_csr`` shell to ``apb_rsp_o[0]``
agt_top (small)            own logic, units boxed                         16         1        none (in the units)        +1941  ``u_csr`` shell to ``apb_rsp_o[0]``
agt_csr (full)             whole                                          60,170     8,535    none                       +458   ``u_ctx/clear_ctx_o[0]`` to ``kill_ctx_o[0]``
agt_csr (small)            whole                                          18,535     2,719    none                       +458   ``u_ctx/doorbell_o[16]`` to ``kill_ctx_o[0]``
agt_param (full)           whole                                          30,543     36,888   120 x 128x64               +146   ``acquire_valid_i`` to ``g_slot[1].epoch[9]``
agt_param (small)          whole                                          27,094     19,884   60 x 128x64                +80    ``acquire_valid_i`` to ``g_slot[1].epoch[10]``
agt_cmd (full)             whole                                          457,049    61,257   7 x 128x64                 +41    ``g_seq[0].u_seq/u_pass/open_valid_o`` to ``open_o[88]``
agt_cmd (small)            whole                                          213,535    29,156   10 x 32x46                 +100   ``g_seq[0].u_seq/state_q[0]`` to ``job_abort_o[0]``
agt_strm (full)            whole                                          1,002,064  193,240  128 x 128x64, 415 x 32x46  +50    ``wr_req_ready_i`` to ``u_unpack/u_gearbox/out_o[3835]``
agt_strm_wr_port (full)    submodule                                      16,080     6,081    48 x 32x46                 +1015  ``q_blk_i[39]`` to ``q_hit_o[1]``
agt_strm_rd_port (full)    submodule                                      32,275     12,996   32 x 128x64                +29    ``df_ar_i[35]`` to ``df_raw_blk_o[0]``
agt_strm_share (full)      submodule                                      1,568      n/a      none                       +439   ``cap_i[16]`` to ``open_room_o``
agt_strm_wstream (full)    submodule                                      72,263     n/a      none                       +911   ``open_i[14]`` to ``left_q[102]``
agt_spad (full)            whole, banks boxed                             355,689    42,511   none (in the banks)        +124   ``rd_req_i[838]`` to ``rd1_bank_ok_q[59]``
agt_spad (small)           whole, banks boxed                             68,997     8,611    none (in the banks)        +243   ``rd_req_i[212]`` to ``rd1_bank_ok_q[0]``
agt_spad_bank (full)       submodule                                      20,852     49,227   171 x 128x64               +1232  ``wr_data_i[86]`` to the ``u_ram`` macros
agt_ntt (full)             whole, butterfly lanes boxed                   135,471    29,055   200 x 32x46                +117   ``cmd_ready_i`` to ``rd_group_q[7]``
agt_ntt (small)            whole, butterfly lanes boxed                   36,677     7,722    50 x 32x46                 +66    ``rd_q[14]`` to ``cmd_o[81]``
agt_ntt_ring (full)        whole, butterfly lanes boxed                   105,647    26,070   200 x 32x46                +211   ``slot_free_i`` to ``credit_q[4]``
agt_ntt_ring (small)       whole, butterfly lanes boxed                   29,057     6,792    50 x 32x46                 +244   ``slot_free_i`` to ``credit_q[4]``
agt_ntt_addr (full)        submodule                                      10,608     1,054    none                       +326   ``group_i[6]`` to ``req_o[718]``
agt_twid (full)            whole, Barrett lanes boxed                     159,000    39,058   226 x 32x46                +401   ``set_ready_i`` to a ``u_sets`` RAM macro
agt_twid (small)           whole, Barrett lanes boxed                     57,491     12,619   59 x 32x46                 +422   ``u_order.rd_ptr_q`` to ``order_o[0]``
agt_perm (full)            whole                                          421,584    109,973  810 x 32x46                +38    ``wr_req_ready_i`` to ``slot_free_o``
agt_perm (small)           whole                                          98,072     26,865   206 x 32x46                +40    ``cmd_valid_i`` to ``rd_req_valid_o``
agt_perm_lanes (full)      submodule                                      83,319     8,917    none                       +1072  ``map_i[2]`` to ``blk_o[3065]``
agt_perm_auto (full)       whole                                          989,978    163,400  627 x 32x46                +50    ``wr_req_ready_i`` to ``s_used_q[5]``
agt_perm_auto_addr (full)  submodule                                      4,768      517      none                       +468   ``log_n_i[0]`` to ``addr_o[337]``
agt_alu (full)             whole, row buffers in RAM, lanes boxed         338,450    105,871  832 x 32x46                +84    ``u_store/send_chunk_q[1]`` to ``stream_o[1000]``
agt_alu (small)            whole, row buffers in flip-flops, lanes boxed  356,082    48,905   none                       +98    ``u_fetch/head_q[0]`` to ``pull_o[6]``
agt_alu_fetch (full)       submodule, buffers in RAM                      123,712    65,828   624 x 32x46                +76    ``head_q[0]`` to ``pull_o[3]``
agt_alu_fetch (small)      submodule, buffers in flip-flops               215,733    30,588   none                       +99    ``head_q[0]`` to ``pull_o[6]``
agt_bconv (full)           whole, MAC array and reduction boxed           175,815    54,983   408 x 32x46                +259   ``wr_req_ready_i`` to a ``u_wbuf`` RAM macro
agt_bconv (small)          whole, MAC array and reduction boxed           272,489    36,198   none                       +177   ``wr_req_ready_i`` to a ``u_wbuf`` row register
agt_bconv_mac (full)       submodule, products boxed                      812,671    168,862  871 x 32x46                +1612  ``drain_out_q[0]`` to ``drain_sums_o[100]``
agt_bconv_mac (small)      submodule, products boxed                      203,669    42,579   221 x 32x46                +1633  ``drain_out_q[0]`` to ``drain_sums_o[1048]``
agt_bconv_red (full)       submodule, products boxed                      363,328    46,818   none                       +1676  ``const_q[680]`` to ``coefs_o[250]``
agt_bconv_red (small)      submodule, products boxed                      88,383     11,682   none                       +1747  ``const_q[0]`` to ``shifted_q[531]``
agt_bconv_intake (full)    submodule                                      1,972      292      none                       +1240  ``task_valid_i[1]`` to ``task_ready_o[3]``
agt_bconv_wbuf (full)      submodule                                      2,120      17,033   204 x 32x46                +1619  ``wr_req_ready_i`` to a ``g_rows[0].u_row`` macro
agt_bconv_recip (full)     submodule                                      1,089      141      none                       +1394  ``modulus_i[3]`` to ``rem_q[19]``
=========================  =============================================  =========  =======  =========================  =====  ========================================================

The worst path of ``agt_param`` in both builds starts at
``acquire_valid_i``, which the budget file takes at 1,700 ps, and ends at a
slot's epoch register after 614 ps of logic (full) and 680 ps (small). The
commit arbiter decides from registered state, so the acquire only cancels a
grant. ASAP7 has no flip-flop with an enable, and the area script merges the
enable multiplexer into the epoch incrementer, which is why the path still
ends in a carry chain.

The worst path of both ``agt_spad`` builds runs from a read request's
address, taken at 1,760 ps, through the request select to the partition
compare of one bank. Each ready output is driven by its own arbiter, and the
request select takes its index from a copy of that arbiter with its own
pointer (Scratchpad, section Ports), so the select's buffer tree (for about
20,000 payload bits on the write side of the full build) is not on the grant
path. The full build's write grant passes four gates from
``wr_req_valid_i[0]`` to ``wr_req_ready_o[1]`` and keeps +474.9 ps, and its
read grant keeps +258.1 ps. On the read side ABC builds part of the request
multiplexer from the valids masked by ``accept_q``, so the read grant still
passes four buffers of that net's tree. In the small build the grants keep
+444.4 ps (read) and +484.3 ps (write). The small run and a second timing
run of the full build's netlist had ``SYN_THROUGH`` set to both ready
outputs, which reports the two grants apart.

``agt_top`` has no budget file, so its ports keep 500 ps. The full
``agt_strm`` row is of commit 050e76d and was also timed with its budget file.
The ``agt_strm_rd_port``, ``agt_bconv_wbuf`` and ``agt_bconv_mac`` rows are of
commit 0e19e7b, which has the same RTL for them as 2c704c2. The read port was
timed with its budget file (section Stream unit submodules), and the other
two have none, so their ports keep 500 ps.
The lanes and the other submodule rows are of earlier RTL and were timed with 500 ps on every port, so a submodule row whose
worst path runs between two ports of a handshake is replaced by the figures
of section Combinational handshakes. ``agt_strm_share`` and
``agt_strm_wstream`` were timed alone in this way, so their paths are shorter
inside the whole ``agt_strm``, where ``u_share`` has +1106 ps and
``u_wstream`` +428 ps.

The Barrett lanes of ``agt_twid`` take their operands from registers, and the
paths into them keep at least +1,996 ps (full) and +2,050 ps (small). In the
full ``agt_alu_fetch``, the pulled vector's valid (``vector_valid_i``)
arrives at 1,700 ps and reaches the operand RAMs with +254 ps. The longest
run was the full ``agt_perm_auto`` (22 minutes and 4.3 GB). The full
``agt_spad`` took 13 minutes, 9 of them in timing.


.. list-table:: Lanes through clock tree synthesis, not routed (``make synth-unit``)
   :header-rows: 1
   :widths: 40 30 30

   * - Lane
     - Area before placement
     - Worst setup slack
   * - Butterfly lane (``agt_ntt_bfly``)
     - 3543 um2
     - +316 ps
   * - Twiddle lane (``agt_mulred``)
     - 3039 um2
     - +612 ps

Full build total
~~~~~~~~~~~~~~~~

No run holds the whole full build, so its total is the sum of the unit runs
above and of ``agt_top``'s own logic. A black box is counted as many times as
it is instantiated, each time with the figures of its own run. The Barrett
lanes are 128 in ``agt_ntt``, 36 in ``agt_twid`` and 64 in ``agt_alu``, and
the digit products are 1,024 in ``agt_bconv_mac`` and 768 in
``agt_bconv_red``. The slack is the lowest of the unit's rows and lanes.

==============  ===============================================  ==========  =========  ============================  =====
Unit            Runs counted                                     Cells       Area       Macros                        Slack
==============  ===============================================  ==========  =========  ============================  =====
agt_top         own logic, units boxed                           16          1          none                          +1941
agt_csr         whole                                            60,170      8,535      none                          +458
agt_param       whole                                            30,543      36,888     120 x 128x64                  +146
agt_cmd         whole                                            457,049     61,257     7 x 128x64                    +41
agt_strm        whole                                            1,002,064   193,240    128 x 128x64, 415 x 32x46     +50
agt_spad        whole with banks boxed, 64 banks                 1,690,217   3,193,039  10,944 x 128x64               +124
agt_ntt         whole, 128 butterfly and Barrett lanes           3,630,767   489,471    200 x 32x46                   +117
agt_twid        whole, 36 Barrett lanes                          1,005,864   148,462    226 x 32x46                   +401
agt_perm        whole                                            421,584     109,973    810 x 32x46                   +38
agt_alu         whole, row buffers in RAM, 64 Barrett lanes      1,843,986   300,367    832 x 32x46                   +84
agt_perm_auto   whole                                            989,978     163,400    627 x 32x46                   +50
agt_bconv       whole, MAC array, reduction, 1,792 products      4,891,014   707,911    1,279 x 32x46                 +259
Total                                                            16,023,252  5,412,544  11,199 x 128x64,
                                                                                        4,389 x 32x46
==============  ===============================================  ==========  =========  ============================  =====

Most of the area, 3.19 of the 5.41 mm², is the scratchpad's 64 banks with
their 10,944 register-file macros. The 228 Barrett lanes are a third of the
cells. Before placement every unit has positive slack. The tightest are
``agt_perm`` at +38 ps, from the scratchpad's write grant to ``slot_free_o``,
and ``agt_cmd`` at +41 ps, from a pass opening's valid to ``open_o``. The ``agt_strm`` and
``agt_param`` rows are of the other commits named in that section.

Small build whole
~~~~~~~~~~~~~~~~~

The small build's ``agt_top`` goes through synthesis whole, with only the
Barrett lanes and the digit products boxed (``syn/run.sh agt_top small``). The
run is of the RTL before ``agt_perm_auto``'s write-side output FIFO moved into
RAM, and took about 77 minutes of wall time and 5.0 GB.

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
agt_twid        50 x 32x46 (set FIFO), 9 x 32x46 (lane tables)
agt_cmd         10 x 32x46
agt_alu         none (its chunk RAMs of 288 bits a word stay in flip-flops)
==============  ========================================================

======================================  ==========  =========  ========================================
Counted                                 Cells       Area       Macros
======================================  ==========  =========  ========================================
``agt_top`` run, lanes boxed            2,482,384   1,140,437  2,828 x 128x64, 8 x 64x64, 712 x 32x46
60 Barrett lanes of ``agt_mulred``      1,411,440   182,340    none
448 digit products ``agt_bconv_prod``   884,800     109,312    none
Total                                   4,778,624   1,432,089  as the run
======================================  ==========  =========  ========================================

The lanes are counted with the figures of their one-lane runs (32 Barrett
lanes in ``agt_ntt``, 12 in ``agt_twid`` and 16 in ``agt_alu``). The
scratchpad's 2,736 macros are 0.75 of the 1.43 mm².

The timing of the whole netlist in OpenROAD did not finish. Its buffer repair
(``repair_design``) grew to 9.9 GB in four minutes and was stopped for the
machine's memory. The netlist was then timed in OpenSTA alone with the same
``syn/sta.tcl``, constraints and slow-corner libraries (3.0 minutes, 7.8 GB).
OpenSTA builds no buffer trees, so every failing path below has an
unbuffered stage of 0.86 to 3.6 ns. These figures show where the fanout is,
not whether the logic meets 400 MHz.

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
~~~~~~~~~~~~~~~~~~~~~~

The tightest path of the full ``agt_strm`` before placement keeps +50 ps
(``syn/run.sh agt_strm full``, commit 050e76d). It runs from the
scratchpad's write ready ``wr_req_ready_i`` through the unpacker's gearbox to
its output register. The load stream groups keep +213 to +262 ps, the packer
+272 ps, the opening port ``open_ready_o`` +289 ps, the read ports +369 ps or
more and the pool ``u_rpool`` +420 ps.

The write engine issues an AW only into an empty AW register and clears it
when the address is accepted, so ``aw_ready`` never reaches the write drop.
This costs one idle AW cycle per address, which the 16 W beats of a burst
hide. When the issue waited on ``aw_ready``, the path from that input failed
by 30 ps at 20 endpoints.

Timing structures
~~~~~~~~~~~~~~~~~

A few other structures exist for timing, and a change to them should be
timed again.

* ``agt_strm_wstream`` compares every table entry with the write responses
  and skips of all eight sources of a cycle side by side and adds the match
  count once, instead of adding them one source after another.
* ``agt_strm_share`` sums the 16 engine caps in a four-level tree into a
  register and adds the cap of the opening taken in the cycle before, so two
  openings in successive cycles never see the same room. Beside it, the load
  limits are formed after each possible raise, so the room of an opening is
  checked for every raise at once and the admission choice only selects a
  result. The path from an engine's state through an unregistered sum to
  ``open_ready_o`` does not meet the full build's budget.
* ``agt_rr_arb`` masks the requests below its pointer and takes the lowest
  set bit with one add, instead of scanning from the pointer. Yosys proved
  the two forms equivalent for 1, 3, 5 and 16 requesters.
* ``agt_spad`` moves data between clients and banks through one barrel
  rotation of the whole vector by ``rot`` (``agt_spad_rotate``), six levels
  of two-way multiplexers with shared selects, instead of a 64-way select per
  lane. Buffer trees take about 800 ps of its worst path and the six levels
  about 210 ps, so ``SPAD_RD_LATENCY`` stays 4.
* The pipeline arrays of ``agt_bconv_mac`` and ``agt_bconv_red`` are packed.
  Yosys reads an unpacked array written in a loop as a memory with one write
  port per lane, and stalls on it in coarse synthesis.

Layout
------

The layout flow is the stock OpenROAD flow on ASAP7. ``syn/pnr.sh DESIGN
BUILD`` runs it in ``build/pnr/<build>_<design>`` with ``LAYOUT=1``, which
keeps every multiplier lane in its unit because a black box has no LEF view
to place. The floorplan is sized at 40% core utilization with a placement
density of 0.60, and the macros keep a 2 um halo. A submodule with many ports
for its logic needs more die edge for its pins than that floorplan gives, so
``syn/config.mk`` sets a fixed die for it by design name and, where the builds
differ, by build (section Dies of their own). On M4 and M5 the pin placer
finds about 10.2 positions per um of die edge, for example 2,740 on the
269 um edge that 40% utilization gives the full ``agt_cmd_disp``. The die
at 40% is the square root of the synthesized area over 0.4, plus 1 um of
margin on each side. ``agt_cmd_issue`` (9,847 and 9,882 ports) has its pins
on M4 to M7, where the placer finds about 18 positions per um (7,896 on a
110 um die), on a 160 um die. The full build's
``agt_bconv_wbuf`` (12,473 ports) also holds 204 register-file macros, and on
a 310 um die detailed placement failed on the buffers that timing repair put
between macros packed halo to halo (DPL-0036), so it has a 360 um die and a
4 um macro halo over a 2 um placement blockage. Timing is checked at the slow corner
(WC) and the fast corner (BC) with the constraints above.

A design goes through layout whole when its synthesized netlist has at most
40,000 cells, because about 30,000 cells route in an hour and 60,000 need
about 18 GB. ``syn/pnr.sh`` stops a larger one after synthesis, and such a
unit is laid out as its submodules. A submodule run uses the submodule's own
default parameters, which come from the configuration struct of the build.
Where a submodule has the same ports and elaborated logic in both builds
(compared with Yosys after elaboration), one run serves both.

A submodule that is over the limit in both builds runs at a reduced size.
``BUILD=layout`` selects the configuration ``AGT_CFG_LAYOUT`` of ``agt_pkg``,
which is the small build with 32 contexts instead of 16, four
base-conversion lanes (one output position) instead of 64 and four ALU lanes
instead of eight. It is used by layout runs only. ``agt_spad_rotate`` takes its word count from its build's
instance, and the small build's rotation (16 words) stands for the full
build's (64 words, two more multiplexer levels).

An array of identical lanes is laid out as one lane and, in a second run, as
the logic around the lanes. Each lane is a module of its own in a generate
loop. ``agt_bconv_mac_lane`` is one output limb at one position of the
multiply-accumulate array (four digit products and the accumulate).
``agt_bconv_red_est`` and ``agt_bconv_red_back`` are the quotient estimate
and the remainder of one position of the final reduction (nine and three
digit products). The butterfly lane is ``agt_ntt_bfly``, and the 24 operand
RAMs of ``agt_alu_fetch`` with the chunk select behind them are
``agt_alu_operands``. The three base-conversion lanes elaborate to the same
logic in both builds (compared with Yosys), so each runs once.

In the run of the logic around them, the lanes are register shells.
``syn/shell.tcl`` replaces every module that matches ``SYN_SHELLS`` with a
shell written by ``syn/shell.py --live``, which has one library flip-flop at
each data input bit and one at each output bit. The floorplan step removes
every cell that drives no output, and with it all the logic that feeds a
lane, so in these shells each input flip-flop feeds an output flip-flop,
through a chain of XOR gates where an output takes several inputs. Only the
bits of vector outputs share out the input flip-flops, and a one-bit output
repeats one of them. The unit may leave a one-bit output unread (the
butterfly's ``valid_o`` in ``agt_ntt_ring``), and then the floorplan removes
that output flip-flop alone. A path
into or out of a lane is then timed up to the lane's boundary. A shell is
smaller than its lane, so such a run does not show the lane's area or the
length of the wires that cross it, and its XOR paths are not real logic.

==================  ================================================
Design              Shells
==================  ================================================
agt_bconv_mac       ``agt_bconv_mac_lane``
agt_bconv_red       ``agt_bconv_red_est``, ``agt_bconv_red_back``
agt_ntt_ring        ``agt_ntt_bfly``
agt_alu_lanes       ``agt_mulred``
agt_alu_fetch       ``agt_alu_operands``
agt_alu_operands    ``agt_ram_1r1w``
==================  ================================================

The full build's arrays are over the limit even with shells, so the small
build's runs stand for them. ``agt_alu_lanes`` runs at the four lanes of
``BUILD=layout``, because the small build's eight lanes have 56,479 cells
with their multipliers as shells. With shells the small build's arrays have
these sizes: ``agt_alu_fetch`` 23,687, ``agt_bconv_red`` 28,264,
``agt_alu_lanes`` (layout) 28,541, ``agt_bconv_mac`` 32,853,
``agt_alu_operands`` 32,881 and ``agt_ntt_ring`` 35,388 cells. Through the
flow's floorplan step, which removes dead logic, all six keep every shell
cell, except the unread ``valid_o`` flip-flop of ``agt_ntt_ring``, and
``agt_alu_fetch`` keeps all of its 2,900 input and 864 output flip-flops
through placement as well.

``syn/pnr_check.py`` fails a run on any of these: a flow step that stopped, a
missing or cut-off report, a signal net without wires, a violation left in
the detailed router's DRC report, or a negative worst setup or hold slack at
either corner, the reset's recovery and removal checks included. The routed
figures come from ``syn/pnr_final.tcl``, which the flow runs after its own
final report, with parasitics extracted by OpenRCX.

A unit that is over the limit only because of flip-flop row buffers is laid
out as one buffer, a form of ``agt_ram_1r1w`` named in ``syn/config.mk`` and
written ``build:design:form``. The small build's ``agt_alu_store`` holds eight
ALU row buffers (``alu_row``, 288 bits by six rows) and its ``agt_bconv_wbuf``
four conversion row buffers (``bconv_row``, 576 bits by four rows). Both forms
are placed at 25% utilization and 0.45 density. ``agt_twid_derive`` does not
elaborate at its default parameters, so its runs take their build's instance
counts (3, 32 and 8 lanes, product lanes and chunks in the full build, and 1,
11 and 6 in the small build).

``make pnr`` keeps a record of every layout run in ``syn/pnr_runs.tsv`` and
starts only the runs whose record is missing or stale. A record holds the
run's build, design and form, its figures, its commit and a digest of what it
was built from. The digest covers the flow settings that ``syn/config.mk``
exports for that run, the files those settings name (``syn/constraint.sdc``,
``syn/pnr_cts.tcl``, ``syn/pnr_final.tcl``, and ``syn/shell.tcl`` and
``syn/shell.py`` for a run with shells) and the RTL files that the design
elaborates, as slang lists them with ``--depfile-trim``. A change to another
design's die, or to a file only other designs use, leaves a record standing.
A change to ``agt_pkg``, the constraints, a hook or a shared default makes
every record stale, even where it touches only a configuration that the run
does not use. ``syn/pnr.sh`` and the flow itself are not in the digest. A
failed or over-limit record stands until its sources change. A run killed by
a signal is recorded as stopped, and a run stopped from outside leaves no
record, so both are started again.

``syn/pnr_runs.py`` starts the runs largest first, at most one per
``PNR_CORES`` cores (2). It starts one while the sum of estimates stays within
``PNR_MEMORY_BUDGET`` GB (14) and, for every run after the first, the machine
has that much memory available. The estimate is 1.5 GB plus 0.3 GB per 1,000
synthesized cells, or 1.1 times the peak of a routed or killed run if larger,
and 6 GB with no record. Each run works under ``PNR_MEMORY_CAP`` bytes (12 GB)
on ``PNR_CPUS`` and is recorded as it ends. ``syn/pnr_check.py`` then prints
the per-unit table and fails on a missing, stale, failed, stopped or
over-limit record. A missing report or section, an open, a router DRC
violation and a negative slack at either corner are recorded as failures with
their reason. ``PNR_CELL_LIMIT`` sets the cell limit (40,000), and a limit of
0 stops every run after synthesis, which gives a design's cell count in a few
minutes.

.. code-block:: sh

   make pnr-plan                                   # what make pnr would start
   make pnr-unit UNIT=agt_ntt_bfly BUILD=full      # one run, whatever its record
   python3 syn/pnr_runs.py --record --tree TREE --work TREE/build/pnr RUN...

Plan
~~~~

``PNR_RUNS`` lists 94 runs, the smallest distinct submodules of every unit
first. The table gives the form each unit takes.

=============  ======================================================
Unit           Form in layout (both builds unless named)
=============  ======================================================
agt_csr        ``agt_csr_ctx``, in the full build at the size of
               ``BUILD=layout`` (30,836 cells against 60,592), and the
               whole ``agt_csr`` with its register decode in the small
               build and at ``BUILD=layout``
agt_param      whole
agt_cmd        ``agt_cmd_open``, ``agt_cmd_alloc``, ``agt_cmd_end``,
               ``agt_cmd_const``, ``agt_cmd_plan``, ``agt_cmd_issue``,
               ``agt_cmd_disp``, the four parts of ``agt_cmd_seq``,
               ``agt_ksw``, ``agt_ksw_setup``, ``agt_ksw_pass``,
               ``agt_ksw_size``, and ``agt_cmd_ring`` in the small build
               only (13,929 cells against 50,567)
agt_strm       ``agt_strm_share``, ``agt_strm_ctrl``, ``agt_strm_store``,
               ``agt_strm_swb``, ``agt_strm_dfetch``, ``agt_strm_load``,
               ``agt_strm_rstream``, ``agt_strm_pf``, ``agt_strm_wr_port``,
               ``agt_strm_rd_port``, ``agt_strm_gearbox``,
               ``agt_strm_row_buf``, and ``agt_strm_wstream`` in the small
               build only (23,735 cells against 72,263).
               ``agt_strm_gearbox`` (76,485 cells) has no form under the
               limit
agt_spad       ``agt_spad_bank``, and ``agt_spad_rotate`` at the small
               build's 16 words (25,088 cells) for both builds
agt_ntt        the lane ``agt_ntt_bfly`` with its Barrett multiplier,
               ``agt_ntt_addr``, and ``agt_ntt_ring`` of the small build
               with its lanes as shells
agt_twid       ``agt_twid_seed``, ``agt_twid_derive`` in the small build
               only (28,982 cells against 91,811), and the Barrett lane of
               ``agt_ntt_bfly``
agt_perm       ``agt_perm_turn`` and ``agt_perm_lanes`` in the small build
               only (25,960 cells against 103,475, and 17,170 against
               83,319)
agt_alu        ``agt_alu_store`` in the full build, and in the small build
               one of its eight row buffers (``agt_ram_1r1w`` at 288 bits by
               six rows). ``agt_alu_operands`` and ``agt_alu_fetch`` of the
               small build with shells, and ``agt_alu_lanes`` at
               ``BUILD=layout`` with its multipliers as shells
agt_perm_auto  ``agt_perm_auto_addr``, ``agt_perm_auto_intake``,
               ``agt_perm_auto_wr`` in the small build only (36,185 cells
               against 117,339) and ``agt_perm_turn``.
               ``agt_perm_auto_tag`` and ``agt_perm_omega`` (334,962
               cells) have no form under the limit
agt_bconv      ``agt_bconv_prod``, ``agt_bconv_recip``, ``agt_bconv_intake``,
               ``agt_bconv_wbuf``, the lanes ``agt_bconv_mac_lane``,
               ``agt_bconv_red_est`` and ``agt_bconv_red_back``, and
               ``agt_bconv_mac`` and ``agt_bconv_red`` of the small build
               with their lanes as shells
agt_top        the eleven units above
=============  ======================================================

The full build's arrays of lanes (``agt_bconv_mac``, ``agt_bconv_red``,
``agt_ntt_ring``, ``agt_alu_lanes`` and ``agt_alu_fetch``) are laid out as
their lanes and as the small build's form with shells, and the small build's
flip-flop row buffers of ``agt_alu_store`` and ``agt_bconv_wbuf`` one buffer
at a time.

Three submodules have no form under the cell limit, and their runs stop
after synthesis. ``agt_perm_omega`` and ``agt_strm_gearbox`` have the same
logic in both builds. ``agt_perm_auto_tag`` has one lane per coefficient of
a row, 256 in the full build and 64 in every other configuration, each with
its table adder, its operand select and its conditional negation. Only about
8% of its cells are flip-flops, and its lane table is read by every lane in
every cycle, so it is logic rather than an array for a RAM macro. The lanes
are written as generate loops, so there is no lane module to lay out on its
own, and no configuration of ``agt_pkg`` has fewer than 64 lanes. A form
under the limit needs the lane as a module of its own, laid out once and as
a shell in the small build's tag.

Layout results
~~~~~~~~~~~~~~

The runs below pass on the present constraints and RTL, each recorded in
``syn/pnr_runs.tsv`` with the digest of its sources and the commit it was run
from. Cells is the synthesized count, Placed the count after timing repair and
clock tree synthesis without fill and tap cells, and Area their area in square
microns. Slack is in picoseconds, Wall min the run's wall time in minutes and
Peak GB the largest resident size of one flow step. Every run counts its input
and output delays from a register's clock pin after clock tree synthesis. A
record whose sources change goes stale, and ``make pnr`` runs it again.

========================  ======  ======  ======  =====  ========  =======  ========  =======  ===  ========  ========  =======  =======
Design                    Build   Cells   Placed  Area   WC setup  WC hold  BC setup  BC hold  DRC  Unrouted  Wall min  Peak GB  Commit
========================  ======  ======  ======  =====  ========  =======  ========  =======  ===  ========  ========  =======  =======
agt_bconv_intake          full    2,971   3,642   466    +687      +47      +857      +41      0    0         28.5      2.9      2005cfe
agt_bconv_intake          small   1,532   2,060   293    +733      +37      +887      +39      0    0         34.9      2.6      2005cfe
agt_bconv_mac_lane        full    10,066  10,017  1,273  +689      +62      +1388     +30      0    0         46.2      3.6      2005cfe
agt_bconv_prod            small   1,975   1,994   242    +819      +118     +1451     +83      0    0         51.8      1.6      2005cfe
agt_bconv_recip           full    1,089   1,182   151    +1267     +31      +1672     +38      0    0         5.0       1.3      2c704c2
agt_bconv_red_back        full    7,384   5,681   704    +748      +77      +1417     +51      0    0         10.2      2.3      2c704c2
agt_bconv_red_est         full    19,338  17,759  2,244  +682      +67      +1355     +32      0    0         30.0      5.3      2c704c2
agt_cmd_alloc             full    2,008   2,318   266    +17       +41      +221      +37      0    0         21.0      3.4      2005cfe
agt_cmd_alloc             small   1,063   1,206   135    +32       +57      +234      +37      0    0         9.1       1.3      2c704c2
agt_cmd_const             full    329     410     46     +177      +34      +244      +43      0    0         6.1       1.1      2c704c2
agt_cmd_const             small   165     218     28     +179      +37      +243      +41      0    0         2.4       1.0      2c704c2
agt_cmd_end               full    2,444   3,282   350    +37       +26      +71       +35      0    0         62.2      3.1      2005cfe
agt_cmd_end               small   987     1,518   190    +44       +24      +75       +36      0    0         12.9      1.3      2005cfe
agt_cmd_open              full    1,250   1,732   144    +24       +44      +129      +40      0    0         6.0       1.0      2005cfe
agt_cmd_open              small   335     618     50     +88       +37      +151      +41      0    0         6.2       1.1      2c704c2
agt_cmd_plan              full    5,660   5,976   706    +1191     +66      +1366     +49      0    0         32.9      2.4      2005cfe
agt_cmd_plan              small   5,648   5,946   705    +1144     +70      +1360     +49      0    0         41.9      2.3      2005cfe
agt_cmd_seq_const         small   9,186   11,841  1,741  +33       +56      +225      +47      0    0         31.3      4.8      2c704c2
agt_cmd_seq_fault         full    1,090   1,576   155    +1235     +69      +1641     +48      0    0         6.8       1.2      2005cfe
agt_cmd_seq_fault         small   1,090   1,577   155    +1249     +56      +1652     +48      0    0         6.5       1.0      2005cfe
agt_cmd_seq_slots         full    7,479   9,305   999    +26       +38      +159      +39      0    0         24.6      7.0      d62dd03
agt_cmd_seq_slots         small   7,479   9,298   999    +15       +45      +164      +43      0    0         23.2      6.6      d62dd03
agt_csr                   small   18,535  21,465  2,970  +351      +33      +485      +32      0    0         46.3      7.1      0e19e7b
agt_csr_ctx               layout  28,516  32,416  4,415  +351      +45      +495      +37      0    0         88.5      9.9      0e19e7b
agt_csr_ctx               small   13,213  15,279  2,155  +369      +38      +501      +37      0    0         55.9      5.4      0e19e7b
agt_ksw_setup             full    9,781   10,248  1,308  +1180     +44      +1650     +36      0    0         54.6      3.6      2005cfe
agt_ksw_setup             small   9,781   10,252  1,310  +1171     +42      +1640     +35      0    0         62.8      3.8      2005cfe
agt_ksw_size              full    1,162   1,202   171    +1453     +47      +1758     +38      0    0         6.6       1.2      2005cfe
agt_ntt_addr              full    10,608  11,530  1,141  +37       +100     +639      +100     0    0         19.2      3.2      2c704c2
agt_ntt_addr              small   1,630   1,818   183    +50       +100     +560      +100     0    0         5.8       1.0      2005cfe
agt_ntt_bfly              full    27,631  27,059  3,730  +341      +39      +1240     +22      0    0         60.5      8.1      2c704c2
agt_perm_auto_addr        full    4,768   5,139   545    +334      +205     +1130     +149     0    0         8.8       1.5      2005cfe
agt_perm_auto_addr        small   1,602   1,761   178    +546      +200     +1220     +147     0    0         4.6       1.2      2005cfe
agt_perm_auto_intake      full    2,295   2,834   350    +116      +61      +186      +38      0    0         25.1      2.7      2005cfe
agt_perm_auto_intake      small   1,828   2,196   285    +151      +46      +206      +40      0    0         20.2      2.5      2005cfe
agt_perm_lanes            small   17,170  20,917  1,938  +761      +100     +1356     +100     0    0         51.0      6.0      2c704c2
agt_ram_1r1w (alu_row)    small   10,281  10,603  1,585  +1205     +65      +1601     +49      0    0         23.0      4.8      2c704c2
agt_ram_1r1w (bconv_row)  small   14,918  15,722  2,305  +1138     +68      +1608     +40      0    0         24.1      6.7      2c704c2
agt_strm_ctrl             full    2,101   2,931   300    +59       +54      +297      +36      0    0         32.9      3.2      2005cfe
agt_strm_ctrl             small   995     1,473   153    +146      +52      +303      +45      0    0         18.7      2.9      2005cfe
agt_strm_dfetch           small   12,272  12,970  1,754  +58       +53      +254      +37      0    0         23.4      4.3      2c704c2
agt_strm_row_buf          full    1,457   1,541   233    +1502     +36      +1767     +40      0    0         10.0      1.2      2005cfe
agt_strm_rstream          small   3,817   4,357   512    +48       +39      +178      +37      0    0         16.2      1.9      2c704c2
agt_strm_share            full    1,477   1,649   177    +124      +44      +275      +40      0    0         7.5       1.2      2005cfe
agt_strm_share            small   550     649     73     +146      +60      +283      +43      0    0         4.4       1.0      2005cfe
agt_strm_store            full    963     1,414   154    +10       +49      +113      +44      0    0         5.2       1.4      2c704c2
agt_strm_store            small   683     1,024   118    +52       +56      +131      +46      0    0         5.5       1.4      2c704c2
agt_strm_swb              full    561     940     108    +686      +50      +749      +36      0    0         7.1       1.2      2c704c2
agt_strm_swb              small   654     1,007   125    +708      +48      +757      +36      0    0         6.3       1.8      2c704c2
agt_twid_seed             full    17,945  18,774  2,253  +414      +32      +1162     +37      0    0         52.0      6.0      2c704c2
========================  ======  ======  ======  =====  ========  =======  ========  =======  ===  ========  ========  =======  =======

Every run in the table has no open net or DRC violation and meets setup and
hold at both corners. The tightest setup figure, +9.8 ps at WC in the full
``agt_strm_store``, and the other figures under 40 ps run between ports whose
budget files give the neighbouring unit most of the cycle. The tightest hold
checks, 22 to 40 ps, start at input ports with the 50 ps minimum delay or are
removal checks of the reset. In ``agt_ntt_bfly`` the detailed router needs
several passes (about 4,000 violations after the first, most on M2 where the
cell pins are reached), so the utilization and density stay at 40% and 0.60.

The runs below have not passed. Figures of runs on earlier RTL or constraints
are given as a guide.

========================  ======  =======  ====================================================================
Design                    Build   Cells    Where the run stopped
========================  ======  =======  ====================================================================
agt_bconv_wbuf            full    2,086    detailed placement on the 310 um die (DPL-0036). On the 360 um die
                                           global routing left 18,345 congested gcells after 8 of 30
                                           iterations in about 90 minutes and was stopped, with no record
agt_cmd_issue             both    16,609   pin placement on the floorplan at 40% (7,139 pins against 3,144
                                           positions). On a 180 um die the small build's detailed router
                                           passed 8.4 GB and was killed. On the 110 um die with pins on M4 to
                                           M7 it ended the first router pass with 3,855 violations and was
                                           stopped for memory, with no record. It now has 9,847 ports (17,568
                                           cells small). On the 160 um die the full build's run reached
                                           global routing and was stopped to free the machine's memory, with
                                           no record
agt_cmd_disp              small   8,026    pin placement (3,803 pins against 2,056 positions). On the 100 um
                                           die pin placement passes, and the run has not gone further
agt_cmd_ring              small   14,054   global routing congestion (GRT-0116) at 40% utilization. On the
                                           110 um die global routing ends with no overflow on any layer and
                                           +35 ps of estimated WC setup slack, in 11 minutes and 0.8 GB from
                                           the floorplan, not yet detail-routed
agt_perm_auto_tag         both    378,938  after synthesis, over the cell limit (92,277 cells small), with no
                                           form under the limit (section Plan)
agt_twid_derive           small   28,982   stopped for memory at 7.3 GB, 30% into the first router pass, with
                                           no record
agt_bconv_red (shells)    small   28,264   killed by the kernel at 8.7 GB, 20% into the first router pass with
                                           no violation, while the machine was out of memory
agt_alu_fetch (shells)    small   23,687   stopped after 6 minutes on shells that the floorplan removed. With
                                           the present shells every shell cell stays through placement, and
                                           the run has not gone further
agt_ksw_pass              both    11,878   killed by the kernel when the machine ran out of memory, on the
                                           130 um die, with no result
agt_perm_turn             small   25,960   macro placement on the 120 um die (MPL-0065, the cells do not fit
                                           beside the macros), and the power grid on the 140 um die, where an
                                           M2 channel between two register files could not be repaired
                                           (PDN-0179). On the 180 um die with 4 um halos it reached detailed
                                           routing and was killed by the kernel when the machine ran out of
                                           memory, with no record
agt_param                 full    30,543   global routing, stopped to free the machine's memory, with no record
agt_csr                   layout  33,748   detailed routing, whose second pass ran out of the 12 GB address
                                           space cap at 11.4 GB resident
agt_cmd_seq_data          full    16,641   detailed routing, whose second pass ran out of the 12 GB address
                                           space cap at 11.5 GB resident
agt_spad_rotate           small   25,088   stopped by the kernel for memory on the earlier 450 um die. The
                                           130 um die has not been run
========================  ======  =======  ====================================================================

``make pnr`` as a whole has not been run. On the present constraints and RTL,
50 of the 94 planned runs pass, both ``agt_perm_auto_tag`` runs stop over the
cell limit, and these 42 have no current record: ``agt_alu_store``,
``agt_bconv_wbuf``, ``agt_cmd_seq_const``, ``agt_perm_omega``,
``agt_spad_bank``, ``agt_strm_dfetch``, ``agt_strm_gearbox`` and
``agt_strm_rstream`` (full); ``agt_alu_fetch``, ``agt_alu_operands``,
``agt_bconv_mac``, ``agt_bconv_red``, ``agt_cmd_ring``, ``agt_ntt_ring``,
``agt_perm_auto_wr``, ``agt_perm_turn``, ``agt_spad_rotate``,
``agt_strm_wstream``, ``agt_twid_derive`` and ``agt_twid_seed`` (small);
``agt_alu_lanes`` and ``agt_csr`` (layout); and ``agt_cmd_disp``,
``agt_cmd_issue``, ``agt_cmd_seq_data``, ``agt_ksw``, ``agt_ksw_pass``,
``agt_param``, ``agt_strm_load``, ``agt_strm_pf``, ``agt_strm_rd_port`` and
``agt_strm_wr_port`` (both builds). Several planned submodules run at their
module defaults rather than their instance parameters, which was checked and
fixed for ``agt_twid_derive`` only.

Dies of their own
~~~~~~~~~~~~~~~~~

The runs below have more ports than the pin positions of the floorplan at
40% utilization, so each gets a square die in ``syn/config.mk``. Ports were
counted on the elaborated design and the edge at 40% from the area that the
flow's synthesis step reports. Edge needed is the ports over 10.2 per um, or
over 18 per um for ``agt_cmd_issue`` with its pins on M4 to M7. For each die
in the table the flow's floorplan step was run and OpenROAD's ``place_pins``
placed every pin on it. The dies of ``agt_strm_ctrl``, ``agt_strm_store``,
``agt_perm_auto_intake``, ``agt_bconv_intake``, ``agt_bconv_wbuf`` and
``agt_cmd_seq_const`` (2,690 ports against 2,552 positions at 40%) are
given in the comments of ``syn/config.mk`` and were not checked again.

======================  =====  ======  ======  ========  ======  =====
Design                  Build  Ports   Cells   Edge 40%  Needed  Die
======================  =====  ======  ======  ========  ======  =====
agt_cmd_seq_data        both   4,663   16,641  334       457     130
agt_ksw_pass            both   4,576   11,878  237       449     130
agt_cmd_disp            full   7,224   16,070  269       708     200
agt_cmd_disp            small  3,803   8,026   204       373     100
agt_cmd_ring            small  2,638   13,929  322       259     110
agt_cmd_issue           small  9,847   17,568  316       547     160
agt_alu_store           full   12,480  16,977  875       1,224   340
agt_alu_fetch (shells)  small  4,433   23,687  395       435     130
agt_ntt_ring (shells)   small  7,224   35,388  597       708     200
agt_perm_lanes          small  4,611   17,170  265       452     120
agt_perm_turn           small  4,628   25,960  523       454     180
agt_spad_rotate         small  4,612   25,088  340       452     130
======================  =====  ======  ======  ========  ======  =====

The small ``agt_cmd_ring`` fits the floorplan at 40% but takes about four
fifths of its pin positions, and global routing stopped on congestion there,
so it gets a die with room around its pins and its descriptor RAM. The
small ``agt_perm_turn`` fits as well, with 87% of the positions taken and
6,631 um2 of cells and register files. Its 52 register files placed halo to
halo on a 140 um die left an M2 channel that the power grid could not repair,
so it takes a 4 um halo like the full ``agt_bconv_wbuf`` and a 180 um die to
hold the register files with it. Where a row is "both", the figures are
the full build's, and the full ``agt_cmd_issue`` has 9,882 ports. Every other planned run
fits the floorplan at 40%, the closest being ``agt_cmd_seq_slots`` (1,746
ports for 1,985 positions) and the full ``agt_strm_dfetch`` (2,754 for
3,456). ``agt_twid_derive``, ``agt_perm_turn``, ``agt_perm_auto_wr`` and
``agt_cmd_ring`` are over the cell limit in the full build (91,811, 103,475,
117,339 and 50,567 cells), so their small build's runs stand for both.

Netlist checks
--------------

The netlist checks run on the reduced configuration (``AGT_CFG_REDUCED``,
``rtl/agt_reduced.f``), a verification configuration of the whole top level
and not a product build. It keeps the small build's row of 32 butterflies and
16 banks, its 8 ALU lanes and 12 twiddle lanes. It runs N = 2^12 only with 2 Q
and 2 P limbs, and it has 1,024 rows a bank, 2 contexts, 2 parameter slots, 1
job slot, 4 conversion lanes, 4 read and 4 write slots and 2 prefetch
entries.

The row cannot be made narrower as the RTL stands. ``agt_strm`` packs two
rows into nine 512-bit chunks, which needs at least 64 coefficients a row, and
the pass plans of ``agt_ntt_pkg``, ``agt_ntt_addr`` and ``agt_perm_auto_pkg``
are written for 16 or 64 banks. The gearbox of ``agt_strm_pull`` takes its
unit from the vector width, so 4 and 2 ALU lanes lint, but with 2 lanes its
buffer loop passes slang's unroll limit of 4,000 in Yosys. No netlist with
fewer ALU lanes was made.

``make netlist-check`` first runs the two RTL tests, then makes the netlist
with ``syn/netlist.sh agt_top reduced`` in ``build/syn_reduced_agt_top``, and
then runs the two netlist tests. Each step runs under ``NETLIST_TIMEOUT``
(3 h) and an address-space cap of ``NETLIST_MEMORY_CAP`` (10 GB). The Barrett
and digit-product lanes are black boxes in the netlist, so ``syn/netlist.sh``
writes them beside it as RTL elaborated by Yosys under the module names of
the boxes. The register files are the behavioural models of ``syn/models``.

====================  ==========  ==================================================
Test                  Simulator   What it checks
====================  ==========  ==================================================
test_rtl_ntt_job      Verilator   ``single_ntt`` on the reduced RTL
test_rtl_reset_known  Icarus      the reset bench below on the RTL as Yosys
                                  elaborates it (the netlist's defines, ``proc``,
                                  written as plain Verilog), with its RAMs as
                                  arrays that start unknown
test_reset_known      Icarus      the netlist with the platform's cell models.
                                  Every register, RAM and the reset input start
                                  unknown, the reset is held for eight cycles, and
                                  the AXI valids and readies, the APB ready and
                                  error and the interrupts are sampled at the
                                  release and in each of the 32 cycles after it.
                                  An X or Z on any of them fails.
test_ntt_job          Verilator   ``single_ntt`` on the netlist, one NTT job of two
                                  limbs from the doorbell to the status write-back
====================  ==========  ==================================================

Icarus cannot read the SystemVerilog, so the RTL reset test runs on Yosys's
elaboration, whose unknowns follow Yosys's cells (a multiplexer with an
unknown select merges its inputs) rather than the if and case rules of the
RTL. With the reset held unknown instead of low, the same bench reports 264
unknown samples, so the check does see unknowns. Synthesis maps every
flip-flop without reset to ``DFFHQx4`` (184,533) and every one with reset to
``DFFASRHQNx1`` (7,263), and ``syn/netlist/agt_netlist_flops.v`` gives a view
of both for Verilator, because the platform's models are UDP tables that it
does not read and the flow's ``dff.v`` has no ``DFFHQx4``. Yosys writes some
wide port connections as one line past Verilator's limit of 40,000
preprocessor tokens, so the test compiles a copy in ``build/netlist_reduced``
with those lines broken after their commas, and gcc runs at ``-O0``.

The reduced netlist has 1,701,546 cells (226 MB) without its lane boxes, and
``syn/netlist.sh`` made it in 48 minutes at a peak of 3.4 GB.

==============================  =========
Unit                            Cells
==============================  =========
agt_alu (fetch, store, lanes)   352,766
agt_bconv                       275,404
agt_perm_auto                   235,929
agt_ntt                         224,088
agt_strm                        180,395
agt_spad                        147,228
agt_perm                        105,070
agt_cmd                         97,766
agt_twid                        56,356
agt_param                       21,413
agt_csr and top level           5,131
==============================  =========

Of these, 272,944 cells are 33 RAM arrays of at most 4,096 bits that stay in
flip-flops, 261,336 of them in the ALU's operand and result chunks. Memory in
both simulators grows with the cell count, as the runs on the reduced
``agt_cmd`` netlist alone and on the whole top level show.

=====================================  =========  ===========  =========  ===============================
Run                                    Cells      Peak memory  Wall time  Outcome
=====================================  =========  ===========  =========  ===============================
iverilog, agt_cmd                      97,544     1.12 GB      24 s       compiled
vvp load, agt_cmd                      97,544     0.40 GB      15 s       ran
Verilator parse only, agt_cmd          97,544     0.65 GB      3 s        parsed
Verilator, agt_cmd, no C++ compile     97,544     2.0 GB       7.4 min    verilated
test_rtl_ntt_job                       RTL        not read     3 min      pass
test_rtl_reset_known                   RTL        not read     66 s       pass
test_reset_known, iverilog, agt_top    1,701,546  8.78 GB      51 s       ``std::bad_alloc`` at a 9 GB cap
test_ntt_job, Verilator, agt_top       1,701,546  8.76 GB      41 s       ``std::bad_alloc`` at a 9 GB cap
=====================================  =========  ===========  =========  ===============================

A 9 GB cap therefore holds about 700,000 cells in Icarus and 400,000 in
Verilator. The fixed parts of the top level (agt_bconv's own logic, sized by
its 48 inputs per output, agt_strm and agt_cmd) come to about 600,000 cells,
so even with every lane cut the netlist would stay above what Verilator
compiles under that cap. Neither netlist test has run with the whole memory of
the machine.

Misses
------

================================  ========================  ==============================================================
Check                             Figure                    Cause
================================  ========================  ==============================================================
Full build synthesized whole      no run                    too large for one run on our machines, so it is given as the
                                                            sum of its units (section Full build total)
Small build timed whole with      no figure                 OpenROAD's buffer repair of 2.5 million cells was stopped at
buffer trees                                                9.9 GB. OpenSTA alone, without buffer trees, gives -3179.7 ps
                                                            on unbuffered fanout (section Small build whole)
``make pnr``                      50 of 94 runs pass        42 runs without a current record (section Layout results),
                                                            and ``agt_perm_auto_tag``, ``agt_perm_omega`` and
                                                            ``agt_strm_gearbox`` have no layout form under the cell limit
``make netlist-check``            reset test and NTT job    the reduced netlist (1,701,546 cells) runs Icarus and
                                  fail on the netlist,      Verilator out of a 9 GB cap while compiling, and the row
                                  pass on the RTL           cannot be narrower than 32 butterflies (section Netlist checks)
================================  ========================  ==============================================================

Limits
------

The timing before placement has ideal clocks, no wire load and ABC's area
script, whose paths are slower than those of its speed script. A run with
black boxes is timed through register shells, so the logic inside a lane is
timed only in the lane's own run, and a path that crosses a unit boundary is
timed against the port budget on each side rather than end to end.
Layout covers only submodules under 40,000 cells, so no layout contains a
whole unit of either build, and no layout was run on the full build's
multiplier arrays.

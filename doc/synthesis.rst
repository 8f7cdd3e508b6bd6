Synthesis and timing before placement
=====================================

``make synth`` synthesizes a configuration in ASAP7 with the stock OpenROAD flow, counts its
cells and area per unit, and times the netlist at the slow and fast corners before placement:
``make synth CONFIG=soc-cluster`` (the main configuration), ``make synth CONFIG=edge-pair``, or
``make synth`` for both in turn. It is not part of the per-landing CI. The requirements it
checks: ASAP7, a 500 MHz core clock (``clk``) and a 100 MHz APB clock (``apb_pclk``); a failing
path is fixed in the RTL, never by relaxing a clock; every timing exception has a reason.

What is run
-----------

``bash syn/run_synth.sh CONFIG`` (``make synth-CONFIG`` runs it; ``NUM_CORES`` in the
environment is passed to the flow); everything goes to ``build/syn/CONFIG/``:

1. Two synthesis runs of the same tree, side by side, each ``make -f $FLOW_HOME/Makefile
   DESIGN_CONFIG=syn/config.mk WORK_HOME=build/syn/CONFIG FLOW_VARIANT=... clean_synth
   synth``: the stock flow's Yosys synthesis with the slang front end
   (``1_1_yosys_canonicalize``, ``1_2_yosys``) and its OpenROAD database step (``1_synth``).
   Always from scratch, so the figures belong to the tree as it is.

   - ``FLOW_VARIANT=base``: the flow's flat synthesis. Its netlist is the one timed, and its
     statistics give the totals (cells, macros, area).
   - ``FLOW_VARIANT=hier``: the hierarchical count. ``SYNTH_CANONICALIZE_TCL`` runs
     ``syn/keep_units.tcl`` in the canonicalize step, which marks every instance of the top
     (``u_ingress``, ``u_trk``, ``u_sf``, ...) and the snoop filter's row store
     (``u_sf.u_store``) ``keep_hierarchy``, so the flow's flatten leaves them as modules and
     its statistics (``reports/asap7/ehn_top/hier/synth_stat.txt``) give cells and area per
     unit. Everything inside a unit is flattened into it as in the flat run.
2. ``syn/sta.tcl`` at WC and at BC on the flat netlist, each in its own OpenROAD run through
   the flow's ``run`` target (which exports the flow's settings): the corner's liberty files,
   the LEFs, the netlist ``1_2_yosys.v`` and ``syn/constraints.sdc`` with the pre-placement
   exception below.
3. ``syn/report.py``: the METRIC lines, cell count, area, worst paths, the per-unit timing
   table and the per-unit cell table.

Settings (``syn/config.mk``): ``DESIGN_NAME`` ``ehn_top``; ``VERILOG_FILES`` are the files of
``rtl/ehn_top.f`` read recursively, and ``VERILOG_INCLUDE_DIRS`` ``rtl/include`` plus every
``+incdir+`` of those lists; ``rtl/common/common_sim.f`` is never read, so the SRAM macros are
black boxes from their liberty and LEF files; ``VERILOG_TOP_PARAMS`` are the ``-G`` lines of
``rtl/top/configs/CONFIG.f``; ``SYNTH_HDL_FRONTEND = slang``, ``SYNTH_ARGS = -noabc``
(Yosys' generic ABC pass is skipped; the flow still maps with ABC against the liberty files,
with the core period as its delay target), an empty ``ADDER_MAP_FILE``, ``VERILOG_DEFINES =
-D EHN_ASAP7`` (the technology wrappers select ASAP7 cells); ``CORNER = WC``, ``CORNERS = WC
BC`` with the macro liberty files added to both corners; ``ADDITIONAL_LEFS`` and
``ADDITIONAL_LIBS`` list every macro that the RAM tile wrappers in ``rtl/common/tech/asap7/``
can instantiate (found in those files); ``MACRO_PLACE_HALO = 2 2``; ``NUM_CORES`` from
``nproc``; ``SYNTH_MEMORY_MAX_BITS = 4096``.

The flow refuses an inferred memory of more than 4,096 bits. ``ehn_ram_1p`` and ``ehn_ram_2p``
map larger arrays onto macros, so a refusal names an array written outside the RAM wrappers:
that is a design error to fix in the RTL, and the limit is not raised.

One unit can be synthesized as the top from the same settings and SDC, for example::

   EHN_TOP=ehn_ingress EHN_PARAMS_F=params.f bash syn/run_synth.sh ingress

where ``params.f`` holds the unit's ``-G`` lines (``EHN_FLIST`` selects another file list).

Constraints
-----------

``syn/constraints.sdc`` is the one SDC, for every stage and every top. Times are in ps and
loads in fF, the units of the ASAP7 standard-cell libraries.

Clocks
   ``clk`` 2,000 ps on port ``clk``; ``apb_pclk`` 10,000 ps on port ``apb_pclk`` (when the top
   has it). Ideal clocks: no clock tree exists before clock-tree synthesis, and no uncertainty
   is added.

Clock-domain crossings (no clock groups)
   ``clk`` and ``apb_pclk`` are asynchronous. No clock-group cut is set, so any path between
   them that is not one of the crossings below stays timed at the clocks' tightest edge pair
   and shows. The only crossing is the register block's ``ehn_cdc_rr`` (APB request to the core
   register file, response back): the request and acknowledge levels and each side's alive
   flag through two-flop synchronizers (``ehn_sync``), and two words (request, response) each
   held by its source side while the other side reads it.

   Exception: no timing into each synchronizer's first flop (``sync_meta_q``) from the other
   clock (``set_false_path -from`` the other clock ``-to`` those flops). Reason: that flop
   samples an asynchronous level by design; the path from it to the second flop is on one
   clock and stays timed.

   Exception: each crossing's payload, from its source register to the destination clock's
   flops, has ``set_max_delay`` of one destination period (2,000 ps into ``clk``, 10,000 ps
   into ``apb_pclk``), instead of a cut. Reason: the word is stable for at least one
   destination cycle before the destination reads it (``ehn_cdc_rr``), so it has to arrive
   within that period whatever the phase between the clocks; the bound is what layout then
   keeps. The cells are found by name below each crossing instance; the SDC stops with an
   error when a group is empty, so a renamed register cannot silently drop a constraint.

Exception: reset inputs (ehn_top only)
   ``set_false_path -from`` the ports ``rst_n`` and ``apb_presetn`` when the top has
   ``apb_presetn``. Reason: at ``ehn_top`` each reset input drives only the asynchronous clear
   of its reset synchronizer (``ehn_rst_sync``): the assertion needs no clock and the release
   reaches the domain only through the synchronizer's two flops, so a removal or recovery
   check of the port against its clock and input delay times an event that the synchronizer
   makes harmless (a layout probe found such a removal check into the APB reset synchronizer
   failing by 25 ps at WC). The synchronizer outputs, which clear every other flop, stay timed
   after placement. In a unit synthesized as the top, ``rst_n`` drives the unit's flops
   directly and keeps its checks.

Input and output delays
   Every port except the two clocks has an input or output delay on its own clock: ``apb_*``
   ports on ``apb_pclk``, every other port on ``clk``. The maximum delay is 30 percent of the
   period (600 ps on ``clk``, 3,000 ps on ``apb_pclk``): each port is taken as one end of a
   link to a neighbouring block on the same clock that registers its own end, and the
   neighbour's side (clock-to-output and wire for an input, wire and setup for an output) is
   given 30 percent, leaving 70 percent to the home node's logic between the port and its
   first or last register. The minimum delay is 0, so that hold at the inputs and outputs is
   checked as if the neighbour had no hold margin of its own. Inputs are driven by
   ``BUFx2_ASAP7_75t_R``; each output drives 3.898 fF (four X2 buffer inputs, the flow's own
   synthesis load for ASAP7).

Resets
   ``rst_n`` and ``apb_presetn`` assert asynchronously and are released through
   ``ehn_rst_sync`` in each domain; every other flop's asynchronous clear or set is on a
   synchronized reset. Their recovery and removal checks belong to the layout flow, after
   placement, when the reset nets have been buffered and have wires; ``make synth`` does not
   run placement, so they are not checked here.

Exception before placement only: asynchronous set and clear pins
   ``set_false_path -to [all_registers -async_pins]``, applied only when ``syn/sta.tcl`` sets
   ``ehn_pre_place`` before reading the SDC; the flow's own stages never see it. Reason:
   before placement each reset net is one unbuffered net driving every flop of its domain
   (thousands of pins), so its recovery and removal figures are those of an unbuffered net,
   not of the design. Paths to data pins are still timed, including any that passes through a
   reset net.

There is no other exception: no multicycle path, no false path between flops other than the
synchronizers' first stages, no relaxed clock.

Run of the crossing constraints, 2026-12-19, on the previous crossing (two ``ehn_cdc_hs``, whose
instances ``u_req_cdc`` and ``u_rsp_cdc`` and reset synchronizer ``u_xing_rst`` are gone; the
present ``ehn_cdc_rr`` constraints have not been run through synthesis and timing): the
register block alone as the top
(``EHN_TOP=ehn_regs EHN_FLIST=<list of rtl/common/common.f and rtl/regs/regs.f>
NUM_CORES=2 bash syn/run_synth.sh edge-pair``), flat and hierarchical runs: every group of
cells found in both netlists; ``cdc payload apb_pclk -> clk``: 49 timed paths (the 49 request
payload bits), worst slack 1,831.1 ps against the 2,000 ps bound; ``clk -> apb_pclk``: 33 paths
(the response payload), 9,830.8 ps against 10,000 ps; no other path between the clocks;
``check_setup`` clean at both corners; WNS +441.4 ps at WC (ports to ports of the unit), hold
WNS +6.1 ps at BC. The reset-input exception applies only to ``ehn_top`` and was not run: no
``ehn_top`` synthesis or layout was made with this SDC.

How to read the output
----------------------

``syn/report.py`` prints, in this order:

METRIC lines, each with the requirement it checks:

=====================  ==========  ===========================================================
METRIC                 Target      What
=====================  ==========  ===========================================================
``synth_wns_wc``       >= 0 ps     worst setup slack at WC (SS, 0.63 V, 100 C), all clocks
``synth_tns_wc``       >= 0 ps     total negative setup slack at WC
``synth_wns_bc``       >= 0 ps     worst setup slack at BC (FF, 0.77 V, 25 C)
``synth_tns_bc``       >= 0 ps     total negative setup slack at BC
``synth_hold_wns_bc``  >= 0 ps     worst hold slack at BC
``apb_wns_wc``         >= 0 ps     worst setup slack at WC of paths captured by ``apb_pclk``
=====================  ==========  ===========================================================

Then plain lines without a target: the cell count (macros included) and the Yosys area; hold at
WC and TNS of hold at BC; the ten worst setup paths at WC and the ten worst hold paths at BC,
one per endpoint, each with slack, the number of combinational cells on it (``levels``), start
point, end point and the top-level instances they sit in (buffers count as levels); setup at WC
by unit (registers grouped by the top-level instance their flattened name starts with,
``(ports)`` for the output ports): register count, failing endpoints, worst slack and its path;
and the ``cdc payload`` lines: for each direction the number of timed paths from the one clock
to the other and the worst slack among them (against the one-period bound for a payload path),
marked ``met`` or ``UNMET``; last, ``check_setup`` at each corner
(unclocked flops, unconstrained endpoints, ports without delays, combinational loops), clean
or with the number of findings (listed in ``sta_WC.rpt.check`` and ``sta_BC.rpt.check``).

Then the cells and area by unit, from the hierarchical run: one line per unit (instance path,
module definition, cells, macros among them, area in um^2 and share of the hierarchical
total), a sub-unit's line under its unit's and counted inside it, ``(top)`` for the cells of
the top itself; then the hierarchical total and, beside it, the flat run's total. A unit
missing from the statistics, a section that cannot be read, or a unit total that does not add
up to the hierarchical total is an error (exit status 2).

The exit status is 0 when every target and the crossing bound are met and ``check_setup`` is
clean, 1 when one of them is not, and 2 when a step fails or a report, a section or a value is
missing or a line cannot be parsed. The full path reports (with fanout, load and slew) are in
``build/syn/CONFIG/sta_WC.rpt.txt`` and ``sta_BC.rpt.txt``, the flow's logs in
``build/syn/CONFIG/logs/``.

Latest figures
--------------

Each figure below names the configuration and the commit of the RTL it is from. Commit
``fb6a719`` (the store's bank count capped by its ``BANKS`` parameter) changes no shipped
configuration: both elaborate as at ``ab3fdb3``. ``8bf2c55`` changes only the one-port bank
store, which edge-pair does not have, so the edge-pair figures stand for it too (not re-run).

edge-pair
~~~~~~~~~

Run of 2026-12-19, edge-pair, RTL of commit ``ab3fdb3`` (the snoop-filter store as a register
file for small filters), with this page's scripts: ``NUM_CORES=2 nice bash syn/run_synth.sh
edge-pair`` (what ``make synth CONFIG=edge-pair`` runs). Both synthesis runs took 873 s side
by side, on a machine shared with other builds (load 30 to 50 on 8 cores); timing about one
minute per corner.

=====================  ==========  ==========  ======
METRIC                 Value (ps)  Target      Result
=====================  ==========  ==========  ======
``synth_wns_wc``       593.8       >= 0        met
``synth_tns_wc``       0.0         >= 0        met
``synth_wns_bc``       735.3       >= 0        met
``synth_tns_bc``       0.0         >= 0        met
``synth_hold_wns_bc``  9.2         >= 0        met
``apb_wns_wc``         6,772.4     >= 0        met
=====================  ==========  ==========  ======

Cells (flat run): 111,451, of which 3 macros (``fakeregfile_64x64``, the snoop-filter
register file). Area (Yosys, before placement): 16,090.0 um^2. ``check_setup`` is clean at
both corners. Clock crossings: worst payload margin to one destination period 1,831.1 ps
from ``apb_pclk`` to ``clk`` and 9,831.0 ps from ``clk`` to ``apb_pclk``.

Cells and area by unit (hierarchical count; ``u_sf.u_store``, marked -, is counted inside
``u_sf``):

========================  ==========  ======  ===========  ======
Unit                      Cells       Macros  Area um^2    Share
========================  ==========  ======  ===========  ======
``u_memif``               44,491      0       5,712.4      39.5%
``u_dtx``                 20,526      0       3,125.7      18.2%
``u_ingress``             15,867      0       2,421.7      14.1%
``u_trk``                 12,670      0       1,638.5      11.2%
``u_sf``                  7,850       3       1,798.2      7.0%
- ``u_sf.u_store``        1,520       3       874.9        1.3%
``u_snp``                 7,750       0       1,206.8      6.9%
``u_regs``                1,704       0       263.3        1.5%
``u_ccp_rsp_out``         1,040       0       160.2        0.9%
``u_pe``                  587         0       80.7         0.5%
``u_ccp_rsp_in``          130         0       21.2         0.1%
two ``ehn_rst_sync``      10          0       1.9          0.0%
(top)                     87          0       6.4          0.1%
Total (hierarchical)      112,712     3       16,437.0
Total (flat run)          111,451     3       16,090.0
========================  ==========  ======  ===========  ======

The store holds the register file's same-cycle write bypass (a 189-bit register and
multiplexer), the write-port multiplexers of the reset sweep and the sweep counter; its area
includes the 3 macros. No breakdown of its 1,520 cells was made. The rest of ``u_sf`` (6,330
cells) is the lookup pipeline, SECDED, match and scrubber.

Before the store change (commit ``947b56e``, eight one-port banks of 8 rows, each a flop
array under the wrappers' 4,096-bit limit), the same hierarchical count of edge-pair gave
``u_sf`` 86,793 cells and 12,783.5 um^2, of which the store 80,463 cells, and a total of
191,551 cells (16,437.0 um^2 after the change against 27,487.6 um^2 before). That run used
this page's scripts on the older tree (hierarchical run only, no timing).

Worst setup path at WC by unit (levels are the combinational cells on the path, buffers
included):

===================  =========  ======  ============================================================
Unit                 Slack ps   Levels  Start point -> end point
===================  =========  ======  ============================================================
``u_memif``          593.8      20      ``mem_rid_i[0]`` (input) -> ``g_port[0].u_rret.u_md_skid``
                                        data register
``u_ingress``        782.4      13      ``ccp_req_opcode_i[7]`` (input) -> ``g_port[1]`` request
                                        queue entry
``u_ccp_rsp_in``     942.9      11      ``ccp_crsp_opcode_i[4]`` (input) -> ``snp_trk_q``
``u_dtx``            950.4      11      ``ccp_hdat_ready_i[1]`` (input) -> forwarded-stream skid
``u_sf``             1,030.4    17      ``rdata_out`` of a ``fakeregfile_64x64`` of ``u_store``
                                        -> ``sf_poison_l2_q``
``u_trk``            1,126.9    16      ``u_sf.u_store.busy_o`` -> ``u_alloc.alloc_idx_o[0]``
``u_snp``            1,135.5    6       ``ccp_snp_ready_i[0]`` (input) -> snoop queue count
``u_ccp_rsp_out``    1,179.5    5       ``ccp_hrsp_ready_i[0]`` (input) -> response queue count
``u_pe``             1,223.6    15      ``u_sf.rs_state_o[1]`` -> ``act_mem_rd_o``
``u_regs``           6,772.4    5       ``apb_psel_i`` (input) -> ``u_apb.req_data_o[38]``
===================  =========  ======  ============================================================

soc-cluster
~~~~~~~~~~~

The whole block has not been re-synthesized after the snoop-filter store change: a run of
``make synth CONFIG=soc-cluster`` on the RTL of commit ``ab3fdb3`` (``NUM_CORES=2 nice``) was
stopped after 69 minutes, still in Yosys' ``share`` pass of both runs, on a machine shared
with other builds (load 30 to 50 on 8 cores). No whole-block soc-cluster figure after the
change exists.

The snoop filter alone at soc-cluster parameters was run through the same script, settings
and SDC with ``ehn_sf`` as the top: ``EHN_TOP=ehn_sf EHN_FLIST=LIST EHN_PARAMS_F=PARAMS
EHN_HIER_SUBUNITS=u_store NUM_CORES=2 nice bash syn/run_synth.sh sf-soc``, where ``LIST``
holds ``+incdir+rtl/include``, ``-f rtl/common/common.f`` and ``-f
rtl/snoop_filter/snoop_filter.f`` and ``PARAMS`` holds ``-GN_CCP=8 -GSF_SETS=2048
-GSF_WAYS=16 -GPA_W=40 -GSIDE_W=24`` (the unit bench's soc-cluster shape). Two runs, RTL of
commit ``8bf2c55`` (drain candidates chosen from registers) and, before it, ``ab3fdb3``:

========================  ===================  ===================
Figure                    ``8bf2c55``          ``ab3fdb3``
========================  ===================  ===================
``synth_wns_wc``          +535.2 ps (met)      +197.6 ps (met)
``synth_wns_bc``          +952.6 ps (met)      +810.5 ps (met)
TNS at WC and BC          0.0 (met)            0.0 (met)
``synth_hold_wns_bc``     -1.1 ps (MISSED)     -1.1 ps (MISSED)
cells, flat run           75,710               77,457
area, flat run            76,009.2 um^2        76,126.4 um^2
``ehn_sf``, hierarchical  76,067               74,181
store ``u_store``         50,625               48,788
========================  ===================  ===================

Both have 24 macros (``fakeram7_256x256``), which are most of the area, and a clean
``check_setup`` at both corners.

- The store's cells (cell kinds read from the statistics, not traced one by one): about
  6,000 write-buffer flops (8 rows of 741 bits and their sets) with their load
  multiplexers, the shared drain select, the eight per-bank write-data multiplexers, the
  bank and write-buffer read selects and about 6,400 buffers on the selects' fan-out. The
  rest of ``ehn_sf`` at ``8bf2c55``: the lookup pipeline and scrubber 16,445, SECDED decode
  4,223, two row encoders 1,944 each (the reset sweep's, on constant inputs, folds away in
  the flat run), match 844.
- Setup: at ``ab3fdb3`` the worst path (23 levels) ran from ``lk_valid_i`` (input, 600 ps
  budget) through the read-set select, the bank compare, the drain eligibility and priority
  pick and the per-bank enable to ``ce_in`` of a bank's macros. ``8bf2c55`` picks the drain
  candidates from registers: the store's worst path is 16 levels (``lk_valid_i`` to
  ``addr_in`` of a bank's macros), and the filter's worst path is now at L1, 25 levels, from
  a write-buffer set register through the read-data select and the SECDED decode to
  ``sf_poison_l2_q`` (+689.3 ps).
- Hold: ``synth_hold_wns_bc`` -1.1 ps on ``lk_kill_i`` (input) to ``sf_valid_l2_q``, one cell
  deep: with the unit as the top its inputs have a minimum input delay of 0 with an ideal
  clock, while in ``ehn_top`` ``lk_kill_i`` is driven by the tracker's logic (not checked in
  these runs); it stands here as missed.

No figure of the soc-cluster store before the change was measured here.

The last whole-block run: 2026-12-19, soc-cluster, on commit ``c33d31b`` (the design with
snoop issue and collection and owner forwarding, before the snoop filter's scrubber was
added and before the store change). Synthesis
took about 45 minutes on this machine; timing about one minute per corner.

=====================  ==========  ==========  ======
METRIC                 Value (ps)  Target      Result
=====================  ==========  ==========  ======
``synth_wns_wc``       355.5       >= 0        met
``synth_tns_wc``       0.0         >= 0        met
``synth_wns_bc``       736.5       >= 0        met
``synth_tns_bc``       0.0         >= 0        met
``synth_hold_wns_bc``  6.2         >= 0        met
``apb_wns_wc``         6,772.4     >= 0        met
=====================  ==========  ==========  ======

Cells: 609,394, of which 24 macros (``fakeram7_256x256``, the snoop-filter store). Area (Yosys,
before placement): 146,688 um^2. ``check_setup`` is clean at both corners. Clock crossings:
worst payload margin to one destination period 1,831.1 ps from ``apb_pclk`` to ``clk`` and
9,831.0 ps from ``clk`` to ``apb_pclk``.

Worst setup path at WC by unit (registers by top-level instance; levels are the combinational
cells on the path, buffers included):

===================  =========  ======  ============================================================
Unit                 Slack ps   Levels  Start point -> end point
===================  =========  ======  ============================================================
``u_memif``          355.5      23      ``mem_rid_i[2]`` (input) -> ``g_port[0].u_rret.u_md_skid``
                                        data register
``u_sf``             631.6      20      ``u_store.wb_valid_q[0]`` -> ``ce_in`` of a
                                        ``fakeram7_256x256`` of ``u_store`` (bank 6)
``u_ingress``        749.4      14      ``ccp_req_opcode_i[27]`` (input) -> ``g_port[6]`` request
                                        queue count
``u_trk``            835.2      22      ``u_sf.u_store.wb_valid_q[0]`` -> ``u_alloc.alloc_idx_o[0]``
``u_dtx``            838.9      12      ``ccp_hdat_ready_i[7]`` (input) -> forwarded-stream skid
``u_snp``            887.1      19      ``u_col.col_rly_q[681]`` -> ``u_rly.rsel_oh_s1_q[121]``
``u_ccp_rsp_in``     896.6      11      ``ccp_crsp_opcode_i[4]`` (input) -> ``comp_trk_q``
``u_pe``             1,143.1    19      ``u_sf.rs_side_o[47]`` -> ``up_sharers_o[0]``
``u_ccp_rsp_out``    1,188.6    4       ``ccp_hrsp_ready_i[3]`` (input) -> response queue count
``u_regs``           6,772.4    5       ``apb_psel_i`` (input) -> ``u_apb.req_data_o[38]``
===================  =========  ======  ============================================================

The run before the snoop unit (commit ``c7d1877`` with uncommitted changes, 434,001 cells)
gave ``synth_wns_wc`` 352.5 ps; the snoop path added about 175,000 cells, most of them in
direct transfer (per-stream routing-table lookups for N_MEM + N_CCP streams).

Every path meets the clocks, but only as gate delays with pin loads: ``u_memif`` (23) and
``u_trk`` (22) are past the 15 to 20 levels per stage that the coding rules plan for, and the
``u_sf`` path ends on a macro whose timing is that of its single (typical) corner. These are
the paths to pipeline first. The scrubber added after this run is not in these figures.

Transaction tracker alone (soc-cluster parameters)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit flow: ``EHN_TOP=ehn_trk EHN_FLIST=syn/units/trk.f
EHN_PARAMS_F=$PWD/syn/units/trk_soc-cluster.f EHN_HIER_SUBUNITS= NUM_CORES=2 nice bash
syn/run_synth.sh trk-soc`` (``syn/units/trk.f`` holds ``+incdir+rtl/include``, ``-f
rtl/common/common.f`` and ``-f rtl/tracker/tracker.f``; ``syn/units/trk_soc-cluster.f`` the
soc-cluster parameters of the tracker: ``-GN_CCP=8 -GN_IOP=4 -GN_MEM=2 -GTRK_DEPTH=128
-GPA_W=40 -GSF_SETS=2048``).

The aim (a design review of the tracker, not a requirement): half the tracker's cells of the
revision with the age matrix read by four oldest-first selectors, 128 wake decoders with
128-input OR trees and four 128:1 field multiplexers. This revision replaces the age matrix
(8,128 flops) and its selector by age classes (3 flops per entry) and the wake decoders by one
next-pointer tree and one decoder (``doc/units/tracker.rst``).

Two runs of the unit flow were started side by side on a machine shared with other builds
(load 50 to 70 on 8 cores), niced: one on the tracker of the revision before this change
(round-robin selection of reads, writes and responses, the age matrix for wakes, the wake
decoders) and one on this revision's tracker with an input skid register that this revision
does not have. Of the second run, the hierarchical count finished after 46 minutes of
synthesis: 107,926 cells, 14,992.6 um^2 (38% of it sequential), of which the skid is 357 cells
and 49.0 um^2, so about 107,569 cells and 14,943.6 um^2 without it. By unit (cells):
``u_entry`` 53,724 (the entries' fields and flags, the chain wake), ``u_out`` 16,905 (five
field selects and the output registers), ``u_evt`` 10,010 (event decoders, COMP_ACK check),
``u_alloc`` 8,947 (CAM, free choice), each of the four select stages 3,371, ``u_age`` 1,540,
``u_frep`` 1,594, the victim FIFO 578, the top 787. The first run's hierarchical count
finished after 96 minutes: 162,373 cells, 21,967.8 um^2, of which ``u_age`` (the age matrix)
34,778, ``u_entry`` (with the per-entry wake decoders) 67,987, the oldest-first wake selector
13,179 and each round-robin stage 2,534. So this revision's tracker has about 66% of the
cells and 68% of the area of the one before it: the aim of half is not met. The flat runs
(the timed ones) of both were still in ABC's technology mapping when they were stopped, so
the WNS at WC and the hold at BC of the tracker are not measured.

A generic gate count was run as well, not the ASAP7 flow: Yosys ``read_slang`` of the same file
list and parameters, ``hierarchy; proc; flatten; opt -fast; techmap; opt -fast; stat``
(two-input gates and flops before any technology mapping or ABC, so the gate counts are far
above the mapped ones; they compare the two revisions, they are not cell counts of the
library). The tracker before this change (age matrix for the wake selector, round robin for
the other three, a wake decoder per entry): 236,634 cells, of which 22,756 flops and 213,878
gates (AND, OR, NOT, MUX, XOR). This revision: 149,990 cells, of which 15,273 flops and
134,717 gates: 63% of the cells, 67% of the flops and 63% of the gates. The aim's reference,
the revision with four oldest-first selectors, is larger than this "before" and was not
counted, so the aim of half is not shown met; against the "before" here it is not reached.
What remains is mostly the entries' fields and flags (88 flops per entry), the CAM (128
compares of 34 bits), the event decoders and the five field selects.

Direct transfer alone (unit flow)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ehn_dtx`` as the top through the same script, settings and SDC: ``EHN_TOP=ehn_dtx
EHN_FLIST=syn/units/dtx.f EHN_PARAMS_F=$PWD/syn/units/dtx_CONFIG.f NUM_CORES=2 nice bash
syn/run_synth.sh CONFIG``, where ``syn/units/dtx_soc-cluster.f`` holds ``-GN_CCP=8 -GN_MEM=2
-GTRK_DEPTH=128 -GPA_W=40`` (N_IOP 4 by default) and ``syn/units/dtx_edge-pair.f``
``-GN_CCP=2 -GN_IOP=1 -GN_MEM=1 -GTRK_DEPTH=16 -GPA_W=40``. Run of 2026-12-19 on the RTL of
commit ``83c1a61``, on a machine shared with other builds (load 40 to 70 on 8 cores).

edge-pair parameters (synthesis took 3,203 s for both runs side by side):

=====================  ==========  ==========  ======
METRIC                 Value (ps)  Target      Result
=====================  ==========  ==========  ======
``synth_wns_wc``       490.6       >= 0        met
``synth_tns_wc``       0.0         >= 0        met
``synth_wns_bc``       651.3       >= 0        met
``synth_tns_bc``       0.0         >= 0        met
``synth_hold_wns_bc``  3.2         >= 0        met
=====================  ==========  ==========  ======

Cells (flat run): 129,972, no macros; area 18,411.9 um^2. ``check_setup`` clean at both
corners. By the hierarchical count (128,961): the memory stream 49,290, the lane's park
48,839, the table 9,605, the forwarded-data lane 6,688, each coherent slot 3,200, the I/O
slot 3,188, the atomic line register 2,505, the old-line return 2,369. The two park
instances are 76% of the unit: each holds two 16 x 256 park RAMs, 4,096 bits each, which
``ehn_ram_2p`` keeps as flops (its macro threshold is more than 4,096 bits), so each
instance is about 9,300 flops with their write-enable and 16:1 read selects (the cell kinds
of the statistics: 9,287 flops, 11,352 AO21 and 9,302 AND3 cells in the stream). By
reasoning, not built: one RAM of 2 x TRK_DEPTH words per stream (the beat in the low
address bit, 8,192 bits: tiled from macros) with the two beats read in consecutive cycles
(one read for a line completed by its beat 1, whose beat 1 is on the input) would remove
almost all of them.

soc-cluster parameters, the same commit (synthesis of both runs took 6,996 s on the
loaded machine): ``synth_wns_wc`` +235.2 ps (met; worst ``sd_valid_i`` to ``sd_ready_o``,
port to port, 12 levels), ``synth_wns_bc`` +527.4 ps, TNS 0 at both corners,
``synth_hold_wns_bc`` -42.8 ps (MISSED: the unit's input ports, minimum input delay 0, straight
to the line RAMs' macro write pins, no cell between; in ``ehn_top`` these inputs come from the
protocol engine's action register, the case of the hold paragraph below); 118,942 cells flat, of which 26 macros (``fakeregfile_128x64``: the park RAMs of both memory
streams and of the lane's park, and the two line RAMs), 24,227.3 um^2 before placement. By
the hierarchical count (120,683): the table 28,477, the forwarded-data lane 14,634, each
memory stream and the park 7,942, each coherent slot 4,481, each I/O slot 3,197, the atomic
line register 2,477, the old-line return 2,415, the top 218. The aim for direct transfer (at
most 73,745 cells, half of 147,490) is **missed**. The slots are 48,636 cells (each a line
register of about 600 bits behind a one-hot AND-OR select of 600-bit words from five
sources, four for an I/O port) and the table 28,477 (four ``TRK_DEPTH``:1 lookups of about
20 bits, the per-entry room decode against 13 destinations, the entry compares of eight
event ports); these are what a reduction must address. Not built: one merged source for the
lane, its park and the old-line return (five sources into a coherent slot would become
three); its select would sit on the ``ccp_hdat_ready`` path, whose slack at the last timed
run was +98.2 ps.

Hold of edge-pair before placement
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The whole-block run of edge-pair gave ``synth_hold_wns_bc`` -2.0 ps on paths from the memory
interface's write-back-buffer registers straight into the data pins of its register-file
macros. The macros' liberty files give a hold constraint of 50 ps on their write pins at
every slew (``fakeregfile_64x64``: ``hold_rising`` 0.050 ns on ``wdata_in``, ``wen_in`` and
the address), and before placement a flop's clock-to-output at BC with no wire and an ideal
clock is a little less. This is a figure of the ideal-clock analysis, not a design error: the
stock flow's clock-tree stage (``cts.tcl``) runs ``repair_timing`` after the clock tree is
built, which repairs hold by inserting delay cells on such paths, with the real clock
latencies of the flops and the macros. A register stage in the RTL would not change it (the
new register would drive the same pins directly, with the same clock-to-output), so none
is added. Hold after clock-tree synthesis was not run (see below): the figure stands as
missed before placement.

Layout (make pnr)
-----------------

``make pnr`` is the requirements' release sign-off for layout, outside the per-landing CI: the
stock OpenROAD flow takes edge-pair, the smallest shipped configuration, unit by unit (the
whole block is far past 40,000 cells), from the one flow config (``syn/config.mk``) and the one
SDC (``syn/constraints.sdc``). ``bash syn/run_pnr.sh CONFIG`` (``make pnr`` runs it for
edge-pair; ``make pnr CONFIG=NAME`` for another) writes everything to ``build/pnr/CONFIG/``:

1. The hierarchical synthesis of ``make synth`` (``FLOW_VARIANT=hier``, ``syn/keep_units.tcl``
   keeps every unit instance of ``ehn_top`` a module of its own; no sub-unit), from scratch
   unless ``EHN_PNR_REUSE_SYNTH=1`` keeps a netlist already there. A unit is therefore laid out
   exactly as it is synthesized inside the block (no logic crosses a unit boundary there).
2. ``syn/pnr_split.py`` writes each unit's netlist under a plain module name and lists the
   units (``units/units.txt``: name, instances, cells, state). Units whose netlists are the same
   (a repeated unit with the same parameters, such as the two reset synchronizers) are laid out
   once. A unit of more than ``EHN_PNR_MAX_CELLS`` cells (default 50,000, the size that lays out
   on an 8-core, 24 GB machine) is listed and not laid out.
3. Each unit as the top (``SYNTH_NETLIST_FILES`` names its netlist, so the flow's synthesis step
   only copies it): floorplan (``CORE_UTILIZATION`` 40 %, or the unit's line in
   ``syn/pnr_units.txt``), macro placement with the config's halo, placement (``PLACE_DENSITY``
   0.60), clock-tree synthesis, global and detailed routing, and the flow's final step, which
   extracts the routed wires' parasitics (OpenRCX, ``6_final.spef``). The unit's ports take the
   SDC's port budget: 30 % of the period outside, as for the block's own ports, so a path that
   crosses two units is budgeted at 70 % in each (pessimistic for the block).
4. ``syn/pnr_sta.tcl`` at WC and at BC on the finished database with the extracted parasitics
   and the propagated clock tree: setup and hold WNS and TNS, cells, macros, cell area and
   utilization, signal nets and those without a routed wire.
5. ``syn/pnr_report.py`` prints the per-unit table (cells, macros, area, utilization, setup
   and hold at both corners, nets, unrouted nets, the detailed router's DRC count from
   ``5_route_drc.rpt``, the flow's time) and the METRIC lines ``pnr_wns_wc``,
   ``pnr_hold_wns_bc``, ``pnr_wns_bc``, ``pnr_hold_wns_wc`` (worst over the units laid out,
   target >= 0 ps), ``pnr_drc`` and ``pnr_unrouted_nets`` (sums, target 0). A unit not laid
   out (too large, or left out by ``EHN_PNR_UNITS``) makes the sign-off incomplete (exit
   status 1); a missing or unreadable report of a laid-out unit is an error (exit status 2).

``EHN_PNR_UNITS`` names the units to lay out, in order; ``EHN_PNR_JOBS`` how many run at a
time (default 1); ``NUM_CORES`` the threads of each flow run.

Run of 2026-12-20 (edge-pair, RTL of the start of this revision, commit ``3e4b0df``, before the
ingress, snoop-filter, register and safety changes merged in it): the hierarchical synthesis
(``NUM_CORES=2``, about 26 minutes on the shared machine) gave these units and cells (before
layout): u_atomic 35,912, u_ccp_rsp_in 144, u_ccp_rsp_out 2,133, u_dtx 129,021 (over the
limit), u_ingress 36,970, u_iob 88,759 (over), u_memif 62,942 (over), u_pe 804, u_regs 1,858,
u_apb_rst_sync and u_core_rst_sync 5 (one netlist, laid out once), u_sf 8,978, u_sm 4,561,
u_sm_src 1,832, u_snp 11,849, u_trk 13,706. Laid out, ``EHN_PNR_REUSE_SYNTH=1
EHN_PNR_JOBS=2 NUM_CORES=2``:

- u_ccp_rsp_in, through the whole flow in 352 s: 246 cells after layout, 30.8 um2, 53.1 %
  utilization; setup WNS +1,072.9 ps at WC and +1,242.1 ps at BC, hold WNS +12.3 ps at WC and
  +4.2 ps at BC, TNS 0; 263 signal nets, 0 unrouted; 0 DRC violations.
- u_snp and u_trk were stopped in detailed routing after about 2 h 15 min (at a load of 12 to
  30 from the other builds of the machine), to free the machine for the CI run: u_trk's router
  was in its first optimization iteration with 3,758 violations left, u_snp in its second.
  No figure of theirs is reported.
- The other units were not started. ``make pnr`` has therefore not passed: the METRIC lines of
  the one unit above are not the sign-off's.

What is not run
---------------

- Placement, routing and clock-tree synthesis. The figures are gate delays with pin loads only:
  no wire load, no buffering of high-fanout nets, ideal clocks with no skew or uncertainty.
  Placement adds wire delay, so the slacks here are an upper bound.
- Recovery and removal of the resets (excluded before placement, see above).
- Hold after clock-tree synthesis. Hold here is checked with ideal clocks only.
- Design-rule limits (slew, capacitance, fanout) are listed in the full reports but are not
  targets: before placement the unbuffered reset and high-fanout nets exceed them, and the
  flow's repair steps after synthesis fix them.

Known limits
------------

- The macro liberty files have one (typical) corner, so paths into and out of the SRAM macros
  use typical macro timing at WC and at BC.
- The timed synthesis is flat (the flow's default): unit names in the timing reports are the
  prefixes of the flattened instance names, and a path is attributed to the unit of its end
  point.
- The per-unit cell table comes from the second, hierarchical run. Its units are optimized
  on their own (no constant or logic crosses a unit boundary), so its total differs a little
  from the flat run's; the report prints both totals.
- The crossing bound is checked by rebasing the analyser's tightest edge pair (the greatest
  common divisor of the two periods) to one destination period; it assumes both clocks rise at
  0 and every crossing flop is rising-edge triggered, as in ``ehn_cdc_hs``.
- Yosys' ``share`` pass takes 13 to 16 minutes on soc-cluster (it tries every pair of
  the shift-based decoders, mostly the tracker's ``ehn_trk_dec`` instances) and ABC about as
  long or longer; the whole run takes 36 to 38 minutes on one core.

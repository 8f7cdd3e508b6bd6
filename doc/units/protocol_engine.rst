Protocol engine
===============

The protocol engine (``rtl/protocol``) turns each snoop-filter result into one snoop-filter
update and one action, from one constant rule table shared by the MESI, MOESI and MESIF
directory modes and by MESI-class and release-consistency (RC) requesters. The table is the
rule table of ``doc/protocol.rst``; interfaces are fixed in ``doc/architecture.rst``.

=========================  ==============================================================
File                       Content
=========================  ==============================================================
``ehn_pe.v``               The engine: key, update and action, directory-error recovery,
                           output registers.
``ehn_pe_match.v``         Rule match: every table row in parallel, priority select.
``ehn_pe_popcnt.v``        Popcount of a holder mask (balanced adder tree).
``ehn_pe_rules.txt``       The rule table, typed in from ``doc/protocol.rst`` (rows in match
                           order, abstract tuples of every state and message).
``gen_pe_rules.py``        Generator (Python 3 standard library only).
``ehn_pe_rules.vh``        Generated constant table; committed; not edited by hand.
``protocol.f``             File list (adds ``rtl/protocol`` to the include path).
=========================  ==============================================================

Signal names carry the prefix ``pe_``; ``_s0`` is logic of the result cycle, ``_q`` a register,
``pe_a_*_s0`` a field of the selected table row.

Configuration
-------------

=============  ===============================================================================
Parameter      Meaning
=============  ===============================================================================
``N_CCP``      coherent ports, 1 to 16: width of the sharer vector and of ``act_inv_mask``
``SF_WAYS``    snoop-filter ways, power of 2 from 2 to 16: width of ``rs_way`` / ``up_way``
``TRK_DEPTH``  tracker entries, power of 2 from 8 to 128: width of ``rs_trk`` / ``act_trk``
``PA_W``       physical address width, 32 to 52: ``rs_line`` / ``act_line`` are
               ``LINE_W = PA_W - 6`` bits
=============  ===============================================================================

The ``u_pe`` instance in ``ehn_top`` does not pass ``PA_W`` yet, so the default (40, the value
of both shipped configurations) applies; another ``PA_W`` needs ``.PA_W(PA_W)`` there.

All four are checked at elaboration, and so is the agreement of the generated key layout with
``ehn_defs.vh``. Run-time configuration: ``cfg_proto_i`` (HN_MODE.PROTO). The value 3 is
reserved and is matched as MESI. The register block registers it; it is changed only while
HN_CTRL.EN is 0 and no client holds a line (``doc/protocol.rst``).

Ports
-----

============================  =====  ===========================================================
Signal                        Dir    Meaning
============================  =====  ===========================================================
``clk``, ``rst_n``            in     core clock, active-low asynchronous reset
``cfg_proto_i``               in     directory mode
``rs_valid_i``                in     a snoop-filter result (taken in its cycle, no ready)
``rs_hit_i``, ``rs_way_i``,   in     hit, way (hit way or way to allocate), an empty way exists
``rs_alloc_ok_i``
``rs_state_i``,               in     entry of the hit way; ignored on a miss (the engine uses
``rs_owner_i``,                      DIR_I, no owner, no holders)
``rs_sharers_i``
``rs_rec_i``,                 in     the set has a recoverable way (doc/protocol.rst, Directory
``rs_rec_way_i``,                    errors): the lowest one, its valid bit, whether it holds
``rs_rec_live_i``,                   the lookup's line, its tag, and whether its fault is a
``rs_rec_hit_i``,                    corrupt code (DIR_STATE) rather than a decode error
``rs_rec_tag_i``,
``rs_rec_state_i``
``rs_fence_i``                in     the set has a tag-lost way (set fence)
``cfg_port_class_i``          in     HN_PORTCFGn.CLASS of every coherent port (``N_CCP`` x
                                     ``CLASS_W``): the holders a recovered way is given
``rs_vic_ok_i``,              in     an eligible victim in ``rs_way_i``; a busy way in the set
``rs_busy_any_i``
``vic_room1_i``,              in     victim entries free (tracker, registered)
``vic_room2_i``
``rs_trk_i`` ..               in     sideband: entry, requester, class, opcode, txnid, a
``rs_spec_rd_i``,                    speculative memory read was issued, the line address
``rs_line_i``
``up_*``                      out    snoop-filter update, registered (``doc/architecture.rst``)
``act_*``                     out    action, registered (``doc/architecture.rst``), with
                                     ``act_wait``, ``act_evict``, ``act_set_free``,
                                     ``act_uncorr_way`` and ``act_wr_poison``
``up_recover_o``              out    with ``up_valid``: the update rewrites the recoverable way
                                     ``up_way`` under its own tag (the snoop filter reports its
                                     line on ``ev_*`` unless the state written is DIR_I)
``act_again_o``               out    with ``act_valid``: a recovery recall step; the victim
                                     entry looks up again when its snoops and write-back are
                                     done instead of freeing
``act_holder_o``              out    with ``act_valid``: relation H of the key (the requester
                                     was a holder); the tracker chooses RmvS or RmvI with it
                                     (doc/protocol.rst, Error completion repair)
``act_dir_state_o``,          out    with ``act_uncorr``: the recoverable way's fault was a
``act_dir_line_o``                   corrupt code (DIR_STATE; else SF_UNCORR), and the way's
                                     own line ({``rs_rec_tag_i``, set})
``act_fwd_clean_o``           out    with a forward: the line's state was DIR_F (the target is
                                     the MESIF forwarder, whose copy memory holds); direct
                                     transfer writes nothing when that forward times out
============================  =====  ===========================================================

``act_valid``, ``act_err``, ``act_uncorr``, ``act_sf_full``, ``act_evict``, ``act_set_free``,
``act_again``, ``up_valid``, ``up_evict`` and ``up_recover`` are reset and are one-cycle pulses, zero in every
cycle without a result (the top level ORs ``act_err`` and ``act_uncorr`` into fault events
unqualified). The other fields are loaded with every result and hold their value otherwise; they
have no reset and are meaningful only with ``act_valid`` (``up_way`` .. ``up_sharers``: with
``up_valid``).

Rule table encoding
-------------------

``ehn_pe_rules.txt`` holds the rows of ``doc/protocol.rst`` in the doc's own notation, one row
per line (a line starting with a blank continues the row), preceded by the class and opcode
checks as three rows (``CK_CLASS``: an RC requester with GetS, GetM, PutS, PutE, PutM or PutO;
``CK_OPC``: opcode 9 to 15; ``CK_STATE``: directory state 5 to 7), all ``illegal``. Where the
doc writes the mode "other", the file lists the modes (GS3: MESI,MOESI; GV3: MESI,MESIF).
The file also lists the abstract tuple of every directory state, request message, snoop (and
answer) and client state; state and opcode encodings are taken from ``ehn_defs.vh`` by name.

Key, 13 bits, most significant first: mode (2, HN_MODE.PROTO with 3 matched as MESI), class
(1), directory state (3, DIR_I on a miss), message (4, the request opcode), H, W, X (1 each):

- H: the requester is in the sharer vector;
- W: the state is DIR_EM, DIR_O or DIR_F and its owner field names the requester;
- X: a holder other than the requester exists.

A requester with ``SRC_IO_B`` set is never a holder and never the owner (H = W = 0).

Each source row becomes one or more table rows of {key, mask, action}: a field that matches a
set of values (``S,F,O``, ``Put*``, a mode list, a range) is covered by value/mask cubes, and the
cross product of the fields' cubes gives the table rows, in source order. ``Put*`` rows with
``drop`` are split so that ``DROP`` is set only for PutM and PutO, which carry data. The table
has **52 source rows** (49 rows of ``doc/protocol.rst`` and the 3 checks) and **66 table
rows**; the action word is **29 bits**:

========  =====  ======================================================================
Field     Bits   Meaning
========  =====  ======================================================================
ERR       1      illegal: ``act_err``; every other field of such a row is zero
NS_KEEP   1      next state is the current state; else NS
NS        3      next directory state
OWN       2      next owner: keep, the requester, none
SH        3      next sharers: keep, +r, -r, =r (only r), clr
UPD       1      on a hit the way is written (the row changes state, owner or sharers)
ALLOC     1      next state is not DIR_I: on a miss a way is allocated
DSRC      2      data source (``DSRC_*``)
FWD       2      forward to the owner or forwarder (``SNPK_*``)
INV       2      Inv to: none, holders other than r, holders other than r and the
                 forwarded owner (a row with both Inv and a forward), all holders
                 (``Inv others and r``)
RSP       3      what the requester receives (``RSPK_*``)
GRANT     3      grant with DATA or GRANT (``GRANT_*``; ``DATA none`` is GRANT_NONE)
ACK       1      the requester is given the number of Inv sent: DATA or GRANT, not ATOMIC
WR        1      ``wr``
DROP      1      ``drop`` (PutM and PutO only)
WB        1      ``wb``
CMP       1      ``cmp``
========  =====  ======================================================================

The generated include declares, per table row, ``PE_Rnnn_KEY``, ``_MASK``, ``_ACT`` (binary
literals with an underscore between fields) and ``_RULE`` (the source row), each under a
comment that names the source row, its mode, class, the messages and states it covers with
their abstract tuples, and its actions; then the flattened tables ``PE_ROW_KEY``,
``PE_ROW_MASK``, ``PE_ROW_ACT`` and ``PE_ROW_RULE``, and ``PE_RULE_<name>`` for every source
row. For checkers it also declares the tuples ``PE_ABS_DIR_*``, ``PE_ABS_MSG_*``,
``PE_ABS_SNP_*`` and ``PE_ABS_CLI_*`` (``ABS_W`` bits, {op, data, coh} with the ``ABS_*``
encodings of ``ehn_defs.vh``) and the constant functions ``pe_dir_abs(state)`` and
``pe_msg_abs(opcode)``, which give the tuple of the current directory state and message
(illegal encodings give <None, NP, nco>). A checker bound to ``ehn_pe`` includes
``ehn_defs.vh`` and ``ehn_pe_rules.vh`` and applies them to ``rs_state_i`` and
``rs_opcode_i`` (and to ``up_state_o``). Like ``ehn_defs.vh``, the include turns the
unused-parameter lint off inside itself only.

Generator: ``python3 rtl/protocol/gen_pe_rules.py`` rewrites ``ehn_pe_rules.vh`` and prints the
row counts and widths; ``--check`` writes nothing and fails when the committed include differs
from what it would write. Before writing, the generator enumerates every key (modes 0 to 2,
both classes, all 8 states, all 16 opcodes, all relations): each must match a source row, and
the expanded table must pick the same source row as the source order for every key. It also
checks the actions (a forward only from a state with an owner, DATA with a data source, a grant
with DATA and GRANT, owner ``r`` only for MESI-class rows, no ``wr`` with ``drop``). The
reference model implements the rule table independently from ``doc/protocol.rst``; it does not
read ``ehn_pe_rules.txt`` or the generated include.

Operation
---------

In the result cycle, in parallel:

1. Entry and requester: on a miss the state is DIR_I and owner and holders are zero. The
   requester's one-hot vector (zero for an I/O requester) and the owner's one-hot vector are
   decoded; H, W and X are formed, and the key.
2. Match (``ehn_pe_match``): every table row compares ``(key ^ KEY) & MASK`` with zero. Row
   ``r`` is the first match when it matches and no earlier row whose cube intersects its own
   matches. The set of such earlier rows is a constant computed at elaboration from the table (a
   row disjoint from row ``r`` can never match together with it, so it needs no priority term).
   The first-match vector is one-hot or zero, so each action bit is one reduction OR over the
   rows whose table bit is 1. No row matching (not reachable with the shipped table) counts as
   illegal.
3. Holder masks, in parallel with the match: holders other than the requester, holders other
   than the requester and the owner, all holders, and a popcount of each (``ehn_pe_popcnt``).
   The row's INV field selects the mask and its count after the match.

Error completion repair: for REQ_RMV_I and REQ_RMV_S (opcodes 14 and 13, home-internal) the
relations H, W, X and every ``r`` of the row's actions are those of the coherent port in
``rs_txnid_i[CCP_PORT_W-1:0]`` (the tracker writes the port there; the request answers no one),
for every other opcode those of ``rs_src_i``: one 2:1 multiplexer of CCP_PORT_W bits, selected
by an opcode compare, in front of the requester's port decode.

Busy states: for every message other than REQ_EVICT the key's state is the state the busy
way was made from (DIR_BS as DIR_S, DIR_BE as DIR_EM, code 7 as DIR_O, or as DIR_F with its
forwarder when ``cfg_proto_i`` is MESIF: DIR_BO and DIR_BF share the code), and owner relations
follow that state; a next state written to a busy way is stored as its busy form (DIR_S as
DIR_BS, DIR_EM as DIR_BE, DIR_O as DIR_BO, DIR_F as DIR_BF; DIR_I stays DIR_I). REQ_EVICT sees
the stored state. Both mappings are those of ``ehn_dir_busy`` (``rtl/snoop_filter``), which the
snoop filter uses for its victim ways too, so they are defined once.

Then the outcome, in this order:

- REQ_EVICT that hits a recovery way (DIR_BE whose owner bit is not in its sharers): the
  recovery recall step of ``doc/protocol.rst`` (Directory errors, Recovery recall), before the
  table: ``act_fwd`` = Fwd-GetM to ``rs_owner_i`` with ``act_snp_wb``, nothing else sent; the
  update writes the hit way DIR_BE with owner the lowest remaining sharer (``ehn_first_one``)
  and that sharer removed, with ``act_again``; or, with no sharer left, DIR_I with
  ``act_set_free``. Any other REQ_EVICT that hits applies its EVICT row whatever else the set
  holds.
- ``rs_rec_i`` (not an EVICT that hit): when one of the two previous actions recovered a way of
  this set (``pe_rec1_q`` / ``pe_rec2_q`` with the registered sets ``pe_set1_q`` /
  ``pe_set2_q``) the lookup looks up again (``act_sf_full``, WAIT_NOW, nothing sent, data
  kept). Otherwise ``act_uncorr`` (the directory fault event, with ``act_uncorr_way``,
  ``act_dir_state`` and ``act_dir_line``), and the recovery takes the update when it can:
  ``rs_rec_live_i`` low, or no MESI-class port (``cfg_port_class_i``): ``up_recover`` with
  DIR_I on ``rs_rec_way_i`` and ``act_set_free``; ``rs_rec_live_i`` high with victim room (as
  for an eviction) and a MESI-class port: ``up_recover`` with DIR_BE, owner the lowest
  MESI-class port, sharers the other MESI-class ports, and ``act_evict``. The requester:
  ``rs_rec_hit_i`` (its line is that way's): RSPK_ERR, data of PutM, PutO, PutV and ATOMIC
  released (``act_wd_drop``; an EVICT gets nothing); else, when the recovery took the update:
  ``act_sf_full`` with WAIT_NOW; else (no victim room) the request goes on to the next cases as
  if the way were absent (it is not good: never hit, empty or victim).
- A request other than REQ_EVICT that hits a recovery way: RSPK_ERR, data released as above,
  no update, no snoop.
- ``rs_fence_i`` on a miss of a request other than REQ_EVICT: RSPK_ERR, no update, no snoop;
  PutM, PutO and PutV get ``act_mem_wr`` with ``act_wr_poison``, ATOMIC ``act_wd_drop``. A hit
  goes on to the table.
- An illegal row or no match: ``act_err``; no update, no snoop; ``act_rsp`` = RSPK_ERR.
- A miss whose row allocates (ALLOC, next state not DIR_I) with ``rs_alloc_ok_i`` low:
  ``act_sf_full``; the row is not applied, nothing is sent to the requester, ``act_spec_rd``
  follows ``rs_spec_rd_i`` with DSRC_NONE (direct transfer drops the speculative data), and
  ``act_wait`` is chosen: WAIT_NOW when one of the two previous actions emptied a way of this
  set (``act_set_free``), or when ``rs_vic_ok_i`` and ``rs_busy_any_i`` are both low; else, when
  ``rs_busy_any_i`` (a way of the set is already being emptied): WAIT_SET, no second eviction;
  else, when ``rs_vic_ok_i`` and victim room (``vic_room1_i``, or ``vic_room2_i`` when the
  previous action evicted): eviction: ``up_valid`` with ``up_evict`` on ``rs_way_i``,
  ``act_evict``, WAIT_SET; else WAIT_VIC.
- Otherwise the row applies. ``up_valid`` on a hit when UPD is set; on a miss when ALLOC is
  set (the way ``rs_way`` is allocated). The next state, owner and sharers follow NS/NS_KEEP,
  OWN and SH. ``act_fwd_port`` is the current owner or forwarder when FWD is set, else 0.
  ``act_inv_mask`` is the selected holder mask; ``act_ack_cnt`` is its popcount when ACK is
  set, else 0. ``act_mem_rd`` = (DSRC is memory) and not ``rs_spec_rd_i``.

"Nothing sent" means ``act_data_src``, ``act_rsp``, ``act_grant``, ``act_ack_cnt``,
``act_fwd``, ``act_fwd_port``, ``act_inv_mask``, ``act_mem_rd``, ``act_mem_wr``,
``act_wd_drop``, ``act_snp_wb`` and ``act_expect_comp`` are zero. ``act_spec_rd`` always
follows ``rs_spec_rd_i`` (and ``act_trk``, ``act_src``, ``act_txnid`` the sideband), so that
direct transfer drops the data of a speculative read whose action sends nothing.
``act_line`` always follows ``rs_line_i`` (the address of the snoops and of a forwarded
line's write-back); it is a payload register like ``act_trk``.

Pipelining and Latency
----------------------

One stage: a result in cycle ``r`` gives the update and the action in cycle ``r+1``
(cycle ``3+L`` of the pipeline table of ``doc/architecture.rst``). One result per cycle, no
stall. The ``rs_*`` inputs come from the snoop filter's result registers (``ehn_sf``), so the
whole cycle is available to the engine.

Depth, as measured (before the rule match moved into ``ehn_pe_match`` and before the
directory-error recovery, which adds a 2:1 select in front of the update registers and about two
gate levels to the outcome gating; not re-measured): Yosys ``synth -flatten`` then ``abc -g``
with a generic gate set (AND, NAND, OR, NOR, XOR, XNOR, ANDNOT, ORNOT, MUX, AOI3, OAI3, AOI4,
OAI4) and ``ltp -noff`` on soc-cluster (N_CCP 8, SF_WAYS 16, TRK_DEPTH 128) gives a longest path
of 16 cells, from ``rs_hit_i`` (owner gating, the W compare, the row match, the priority term,
the select of ALLOC, the full-set outcome) to ``up_valid``; 612 cells, 75 flops (measured before
``act_line``, which adds ``LINE_W`` payload flops and no logic; not re-measured). This is a
logic depth, not a timing result: the engine has not been through the ASAP7 flow. With N_CCP =
16 the H/X reductions and the popcounts each add about one level.

If the stage misses 500 MHz at the ASAP7 slow corner, the path to cut is
``rs_hit_i``/``rs_owner_i``/``rs_sharers_i`` -> relations H, W, X -> row match -> priority
select -> ALLOC/ERR -> outcome gating -> ``up_valid`` and the gated action fields. The proposed
split keeps the update one cycle after the result: the snoop filter's result stage computes H,
W, X and the three holder masks per way from the sideband's requester (in parallel with its
way select) and registers them as result fields, so that the engine starts at the row match;
this removes about five levels from the engine and needs new ``rs_*`` ports (an interface
change of the snoop filter and of ``ehn_top``).

Ordering and Stalls
-------------------

The engine has no state beyond its output registers: results are answered in order, one per
cycle, each from its own result only. Ordering between results for the same set (a later
lookup of a set whose update is still in flight) is the snoop filter's read-modify-write
bypass. ``cfg_proto_i`` is read every cycle; changing it with lines held gives results of the
new mode on entries made under the old one (excluded by ``doc/protocol.rst``).

Not built yet
-------------

- The directory fault events (``act_uncorr`` with ``act_dir_state`` and ``act_dir_line``) are
  not yet connected to the fault collector in ``ehn_top`` (the integration's part); the
  poisoned write of a fenced miss goes through the tracker (``act_wr_poison_i``, ``mw_poison_o``)
  as before.
- Bound checkers for the result, update and action interfaces (``dv/assertions/``).

Verification
------------

Run on this unit so far (no unit testbench exists yet; tests are written by others from the
specification):

- ``gen_pe_rules.py``: the exhaustive key check above passes (every key matched, the expanded
  table agrees with the source order); ``--check`` passes on the committed include.
- Verilator 5.052 ``--lint-only -Wall`` and slang, soc-cluster and edge-pair parameters
  (and N_CCP 1 and 16): no warnings.
- Yosys 0.69 ``read_slang``, ``hierarchy``, ``proc``, ``check -assert``, no ``$dlatch``: passes
  for both configurations.
- Verible format check with ``lint/verible_format.flags``: passes on ``ehn_pe.v``,
  ``ehn_pe_popcnt.v`` and the generated include.
- A smoke run (Verilator, not committed) of GS1, PM1, GM2, GS7 (MOESI), ST3, AT2, a full set,
  an uncorrectable lookup and an RC GetS, checked against values read off the rule table.
- With ``rs_line_i`` / ``act_line_o`` added: Verilator ``-Wall`` and slang (soc-cluster and
  edge-pair parameters), Yosys elaboration (both) and the Verible check were repeated and pass;
  the rule table and its include are unchanged (``gen_pe_rules.py --check``). The smoke run
  was not repeated; ``act_line`` is exercised only by the top-level tests.

Back-invalidation, error answers and free event (this revision)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Run: ``make lint`` (Verilator ``-Wall`` and slang, both shipped configurations; Verible;
``gen_pe_rules.py --check``) and ``make elab`` (both configurations): pass. Edge-pair top-level
tests read_miss, write_back, random_mix, share_mesi, share_moesi, share_mesif, set_pressure,
fwd_gets_latency_idle (7 cycles) and ar_latency_idle (5 cycles): pass. A scratch eviction run
(not committed: 7 lines in each of 2 sets of 4 ways from the MESI port, the RC port on its own
lines of the same sets, loads checked against the test's values, memory after a flush, home
idle at the end) passed in MESI, MOESI and MESIF with 150 evictions in 1,195 actions; a scratch
sharing run on 12 lines in 2 sets passed in MESI and MESIF and failed in MOESI on a client-agent
race (by reading the agent code: an RC store's line self-invalidated by the same port's
acquire before the store applies), not on the home. The
unit benches of the tracker and the snoop filter, written for the previous revision, fail on
the behaviour this revision changes (victim reserve, free-report delay, victim choice over
eligible ways); their models are not updated yet. Not run: soc-cluster simulation, ASAP7
synthesis and timing of the changed units, sby proofs.

Directory-error recovery and the rule-match split (this revision)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Run: ``make lint`` targets lint-edge-pair, lint-soc-cluster, lint-format and lint-tables, and
``make elab-edge-pair``: pass (the rule table and its include are unchanged, so ``make formal``
was not re-run). The edge-pair top-level suite (``dv/run.py --config edge-pair --jobs 4``),
before and again after the ``ehn_pe_match`` split: 40 pass, the 8 listed known issues fail and
nothing else; dir_error_mesi, dir_error_moesi and dir_error_mesif fail there only on the AWUSER
poison of the Put's write, which the tracker does not yet carry to the memory interface. With
that tracker and memory-interface change applied to a scratch copy (not on this branch):
dir_error_mesi, dir_error_moesi, dir_error_mesif, race_evict_mesi, read_miss and write_back
pass in edge-pair, and so do the three dir_error tests and write_back on a scratch merge with
the tracker's timeout and isolation revision. Not run: soc-cluster (whose dir_error_mesif has
the F case), any timing.

Busy forwarder (DIR_BF)
~~~~~~~~~~~~~~~~~~~~~~~

A GetS that looks up a busy victim way made from DIR_F before the EVICT is admitted is served
as from DIR_F with its forwarder (GS13), no longer as from DIR_S (GS2, a second F holder);
code 7 is DIR_BF in MESIF (doc/protocol.rst, Directory states). Run: lint-edge-pair,
elab-edge-pair, lint-format and lint-tables: pass. Edge-pair top-level tests race_evict_mesi,
race_evict_moesi, race_evict_mesif, many_lines_mesi, many_lines_moesi, many_lines_mesif,
set_pressure, dir_error_mesi, dir_error_moesi, dir_error_mesif: pass; sf_lookup_rate_top
fails as listed (0.378 lookups/cycle, unchanged). The snoop-filter unit bench (both parameter
sets): 24 passed. Not run: soc-cluster (where many_lines_mesif showed the two F holders), make
formal (the SPIN model is generated from the changed table by the formal flow), timing.

Directory-error recovery on the way's own line, set fence, PutV rows (this revision)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Run: ``gen_pe_rules.py --check`` (PV2 and PV3 now "Inv others and r"), Verilator ``-Wall`` of
``ehn_pe`` alone at both configurations' parameters, ``make lint`` lint-edge-pair and
lint-soc-cluster, ``make elab`` for both configurations: pass. The edge-pair top-level runs
listed in doc/units/snoop_filter.rst (Verification status, this revision) cover the table path
and rc_getv_putv; the recovery outcome was seen only in the scratch dir_error runs described
there (the committed dir_error tests use the former layout). ``make formal-protocol`` (SPIN, its
six searches at the bounds of doc/test_plan.rst, reading the changed PutV rows; PV2 and PV3
are among the rows matched): 6 PASS. Not run: soc-cluster simulation, any test of a recall step with two
or more MESI-class ports (edge-pair has one), of the fence or of DIR_STATE; no depth
measurement of the added outcome gating (about four gate levels beside the row match, by
construction).

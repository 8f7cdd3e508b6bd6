Register block
==============

The register block (``rtl/regs``) is the block's APB4 slave. It runs its APB side on
``apb_pclk`` and keeps every register in the core clock domain, so that configuration outputs,
status inputs and fault events need no crossing of their own. The register map is
``doc/registers.rst``, described in SystemRDL in ``rtl/regs/ehn_regmap.rdl``; the RTL takes
addresses and fields from the hand-written ``rtl/include/ehn_regmap.vh``, which ``make lint``
checks against the description; software uses the generated ``sw/ehn_regs.h`` and
``sw/ehn_regs_enc.h``.

=================  ===========================================================================
Module             Function
=================  ===========================================================================
``ehn_regs``       Parameter checks; the APB4 side (the crossing takes the request from the
                   APB signals and holds the response for PREADY), the crossing ``ehn_cdc_rr``
                   and the core-side register file.
``ehn_regs_core``  Register file, decode, read data and the write pulses to the safety
                   manager in the ``clk`` domain.
``ehn_cdc_rr``     (``rtl/common``) request/response crossing between the two clocks, kept
                   consistent across a reset of either domain alone.
=================  ===========================================================================

Signal prefixes: ``rg_`` (``ehn_regs``), ``cr_`` and ``rq_`` (core side
sequencing and the captured access), ``rr_`` (``ehn_cdc_rr``); ``_q`` / ``_d`` a register and
its next value.

Configuration
-------------

``N_CCP``, ``N_IOP``, ``N_MEM``, ``TRK_DEPTH``, ``SF_SETS``, ``SF_WAYS``, ``IOP_DATA_W``,
``PA_W`` with the ranges of ``doc/architecture.rst`` (checked at elaboration), and
``CCP_RC_MASK`` (``N_CCP`` bits, the reset value of each HN_PORTCFGn.CLASS). They set the
read-only identification values and the number of HN_PORTCFGn registers.

Ports
-----

===========================  ======  ===========================================================
Signal                       Dir     Meaning
===========================  ======  ===========================================================
``apb_pclk``, ``apb_rst_n``  in      APB clock and its reset (release synchronized in
                                     ``ehn_top``); resets the APB side only
``apb_psel_i`` .. ``pprot``  in      APB4 request: PSEL, PENABLE, PWRITE, PADDR (12), PWDATA,
                                     PSTRB, PPROT (not decoded)
``apb_prdata_o`` ..          out     APB4 response: PRDATA, PREADY, PSLVERR
``clk``, ``rst_n``           in      core clock and reset; resets the core side only
``cfg_*``                    out     configuration registers (core domain): HN_CTRL.EN and
                                     ISO_AUTO, HN_MODE.PROTO, HN_PORTCFGn.CLASS and WEIGHT,
                                     the three timeouts, HN_FLT_EN, HN_FLT_FATAL (FLT_N bits)
``st_idle_i``                in      [7] occupancy of the units, bit i = HN_STATUS bit i + 1:
                                     TRK_IDLE, ING_IDLE, SNP_IDLE, DTX_IDLE, MEM_IDLE,
                                     IOB_IDLE, ATOM_IDLE (levels, 1 = idle)
``st_sweep_busy_i``          in      the snoop filter's isolation sweep is running
``st_sweep_left_i``          in      [13] sets the sweep has still to visit
``st_crd_busy_i``            in      [N_CCP] port n holds outstanding credits or retried
                                     requests (HN_CRD_STATUS)
``cfg_errinj_kind_o``,       out     HN_ERRINJ.KIND and HN_ERRINJ1 (core domain), to the
``cfg_errinj1_o``                    safety manager
``rg_*_o``                   out     writes to the safety manager's registers, decode-cycle
                                     pulses with the byte-masked new value: HN_FLT_STATUS
                                     bits to clear, HN_FLT_OVF.OVF clear, LOST bits to clear,
                                     CLR_LOG, HN_ERRINJ SEL and PORT, HN_ISO bits to set,
                                     HN_ISO_CLR bits to release (``doc/units/safety.rst``)
``sm_*_i``                   in      the safety manager's register views: HN_FLT_STATUS,
                                     HN_FLT_LOG0-2, HN_FLT_OVF (OVF and LOST), HN_FLT_CNTn,
                                     HN_ERRINJ, HN_ISO
===========================  ======  ===========================================================

HN_STATUS.IDLE is the AND of ``st_idle_i`` and NOT ``st_sweep_busy_i``. In ``ehn_top`` only
the tracker has an occupancy output today: the other six bits of ``st_idle_i`` are tied to
the tracker's idle (so HN_STATUS.IDLE keeps its earlier meaning, tracker empty, until the units'
own outputs are built), ``st_sweep_busy_i`` and ``st_sweep_left_i`` are tied to 0 until the
snoop filter drives them, and ``st_crd_busy_i`` is tied to 0 until the ingress drives it.

The crossing
------------

An access is carried as a request word {write, address, write data, strobes} (49 bits) from
the APB domain to the core domain and answered by a response word {error, read data}
(33 bits) back, through one ``ehn_cdc_rr`` (``doc/units/common.rst``). It is a four-phase
handshake: the APB side holds the request word in a register and raises a request level; the
core side takes the word, executes the access, holds the response word in a register and raises
an acknowledge level; the APB side takes the response and drops the request; the core side
drops the acknowledge. The words are registers of their source domain that do not change while
the other side may read them. Levels cross, each through ``ehn_sync``: from the APB side the
request, its *up* flag, its *phase* and a *toggle* that changes in every APB edge; from the
core side the acknowledge, its *up* flag, its *mirror* of the APB side's phase and its
*running* flag (out of reset, set in its first cycle after the reset). No other
signal crosses, and no reset reaches the other domain's flops: each side resets with its own
reset only (``apb_rst_n`` the APB side, ``rst_n`` the core side and every register).

The rules that keep the two sides consistent when only one of them is reset:

- The APB side raises a request only when it is up, sees the core side up and sees the
  acknowledge low. It takes a response when it sees the acknowledge high with the core side up.
  No mix of old and new synchronized levels gives a false answer: a core reset clears the
  acknowledge and the up flag at once, and whichever copy shows the change first, the answer
  is the core side's real response (its response word is not reset) or an abort.
- While the APB side sees the core side down, it withdraws a raised request and answers it
  PSLVERR with PRDATA 0, and answers a transfer that starts PSLVERR with PRDATA 0 at once;
  except while it sees the core side running but not yet up (out of reset, coming back): then
  a transfer that starts waits in its setup until the core side is seen up, for at most 12 APB
  cycles of seeing it so, and is answered PSLVERR with PRDATA 0 after that.
- The core side resets down. It comes up only after it has seen the APB side's toggle change
  four times between real samples since its reset: the last of these changes was made at the
  fourth APB edge after the core reset's assertion or later, when every synchronized copy on
  the APB side held levels sampled after the assertion, so the APB side had seen the core side
  down and withdrawn its request by then. So the core side never takes a request that the APB
  side raised before it saw the core reset, however close two core resets come.
- The core side offers a request only when it is up, idle and sees the request high and the
  APB side up; an offer is held until the core logic takes it. It drops the acknowledge when it
  sees the request low. So each rising request is executed at most once.
- The APB side resets down (up and phase low). It waits for a real sample of the core side's
  mirror low (its copy resets to 1), raises its phase, waits for the mirror high and raises its
  up flag. The core side forces the mirror low while it sees the APB side up, and copies the
  phase into it only while it sees the APB side down with nothing in flight (an access it took
  is answered and its acknowledge dropped). So when the APB side is up again no answer of an
  access from before its reset can reach it.

What each reset alone does:

=========================  ===================================================================
Reset, state               Outcome
=========================  ===================================================================
APB reset, APB idle        Nothing is executed. The APB side comes up again by its phase
                           handshake; the first transfer after the APB reset waits for that.
APB reset, access raised   If the core side had taken the request it completes it once (its
                           response is discarded). A request whose level is still in the core
                           side's synchronizer when the APB reset is asserted may still be
                           taken, up to the third core edge after the assertion, and is then
                           completed once with its response discarded; otherwise it is never
                           taken. No later transfer is answered with this access's response:
                           the APB side comes up only once the core side has nothing in
                           flight.
Core reset, APB idle       The registers take their reset values. The core side answers no
                           request until it is up again. A transfer that starts before the
                           APB side has seen the reset is raised and then answered PSLVERR
                           with PRDATA 0 once it does; one that starts while the APB side sees
                           the core side in reset gets PSLVERR with PRDATA 0; one that starts
                           while it sees it out of reset and coming back waits in its setup
                           and completes normally once the core side is up (or gets PSLVERR
                           with PRDATA 0 after 12 APB cycles of that).
Core reset, access raised  The access is answered PSLVERR with PRDATA 0 by the APB side when
                           it sees the core side down. This holds for a transfer that starts
                           in the cycle the core reset is asserted too. It is not executed
                           after the reset; if it was executed before, the reset cleared its
                           effect on the core registers. One exception: an access answered
                           before the core reset whose acknowledge the APB side sees high
                           before it sees the core side down is answered with that response
                           whole (the response word is not reset); one whose acknowledge
                           rises within about three APB edges of the reset may go either way.
=========================  ===================================================================

Every later access completes normally and reads the right word. Assumptions: each reset
assertion lasts at least two cycles of its own clock (``ehn_rst_sync`` in ``ehn_top`` makes it
so); an APB reset lasts at least three core-clock cycles (at 100 and 500 MHz one APB cycle is
five), so that the core side sees it; no assumption on the core reset's length. After a core
reset the core side is up again four to five APB cycles after the reset's release at 100/500
MHz (three core cycles before its copy of the toggle is a real sample, then four toggle
changes), and the APB side sees it up two to three APB edges later, about six to eight APB
cycles after the release (counted from the mechanism, not measured); a transfer that starts
in that time waits for it. After an APB reset the APB side is up again about five to seven
APB cycles after the release (two crossings of the mirror and one of the phase; counted, not
measured).

Cycles per access, in each clock (two-flop synchronizers, so two to three destination edges per
crossing):

=====================  ==================================================================
Step                   Cycles
=====================  ==================================================================
APB setup (capture)    1 APB cycle
request level          2 to 3 core edges
core take, decode,     3 core cycles
offer
acknowledge level      3 to 4 APB edges (2 to 3 synchronizer edges and the decision edge)
APB DONE               PREADY high for the closing access-phase cycle
request low, then      3 to 4 core edges (2 to 3 synchronizer edges and the edge that drops
acknowledge low        it) and 2 to 3 APB edges before the next request may rise
=====================  ==================================================================

With 100 MHz APB and 500 MHz core clocks an access takes about 7 APB cycles (counted from
the table, not measured) from its setup cycle to PREADY, and a back-to-back access waits about
2 more APB cycles in its setup for the acknowledge to fall. Accesses are one at a time.

Register table as built
-----------------------

====================  =====  ======  ===========================================================
Register              Addr   Access  As built
====================  =====  ======  ===========================================================
HN_ID                 0x000  RO      0x45480200 (register-map revision 2.0)
HN_CFG_INFO0          0x004  RO      [4:0] N_CCP, [11:8] N_IOP, [18:16] N_MEM, [27:24]
                                     log2(TRK_DEPTH); soc-cluster 0x07020408, edge-pair
                                     0x04010102
HN_CFG_INFO1          0x008  RO      [3:0] log2(SF_SETS), [12:8] SF_WAYS, [23:16] IOP_DATA_W/8,
                                     [29:24] PA_W; soc-cluster 0x2810100B, edge-pair 0x28080406
HN_CTRL               0x010  RW      [0] EN, reset 0 (``cfg_en_o``); [1] ISO_AUTO, reset 0
                                     (``cfg_iso_auto_o``)
HN_MODE               0x014  RW      [1:0] PROTO, reset 0 (``cfg_proto_o``); a write of 3, or a
                                     change while EN is 1 or HN_STATUS.IDLE is 0, is refused
HN_STATUS             0x018  RO      [0] IDLE, [7:1] ``st_idle_i``, [8] SWEEP_BUSY
                                     (``st_sweep_busy_i``), sampled in the decode cycle
HN_CRD_STATUS         0x01C  RO      [N_CCP-1:0] ``st_crd_busy_i``
HN_TMO_SNP            0x020  RW      [31:0], reset 4096 (``cfg_tmo_snp_o``)
HN_TMO_REQ            0x024  RW      [31:0], reset 65536 (``cfg_tmo_req_o``)
HN_TMO_MEM            0x028  RW      [31:0], reset 4096 (``cfg_tmo_mem_o``)
HN_FLT_EN             0x030  RW      [FLT_N-1:0] (12), reset 0 (``cfg_flt_en_o``)
HN_FLT_STATUS         0x034  W1C     [FLT_N-1:0] sticky, reset 0, kept in the safety manager
HN_FLT_FATAL          0x038  RW      [FLT_N-1:0], reset 0xA08 (SF_UNCORR, DIR_STATE, DIR_TAG)
                                     (``cfg_flt_fatal_o``)
HN_FLT_LOG0           0x040  RO      [1:0] CLASS, [7:4] SRC, [12:8] PORT, [22:16] TRK,
                                     [27:24] WAY, [30] ASET, [31] VALID; reset 0 (safety
                                     manager)
HN_FLT_LOG1           0x044  RO      address [31:0], reset 0
HN_FLT_LOG2           0x048  RO      [19:0] address [51:32], reset 0
HN_FLT_OVF            0x04C  RW      [0] OVF W1C, [1] CLR_LOG write 1 (reads 0), [31:16] LOST
                                     W1C (bits of sources >= FLT_N read 0)
HN_ERRINJ             0x050  RW      [3:0] SEL, [11:8] PORT, [17:16] KIND, reset 0; SEL 5
                                     to 7 or 11 to 15, or CCP_PAR with PORT >= N_CCP: PSLVERR; SEL and
                                     PORT kept in the safety manager, KIND here
                                     (``cfg_errinj_kind_o``)
HN_ERRINJ1            0x054  RW      [3:0] WAY, [5:4] WORD, [9:8] LINK, [22:16] ENTRY, [23]
                                     ENTRY_SEL, reset 0, every value taken
                                     (``cfg_errinj1_o``)
HN_ISO                0x060  W1S     [N_CCP-1:0] PORTS, reset 0; a write of 1 isolates, 0
                                     changes nothing; bits above N_CCP read 0
HN_ISO_CLR            0x064  WO      [N_CCP-1:0]: 1 releases the port; reads 0; any write
                                     while SWEEP_BUSY is 1 is refused (PSLVERR)
HN_ISO_SWEEP          0x068  RO      [0] BUSY (``st_sweep_busy_i``), [28:16] SETS_LEFT
                                     (``st_sweep_left_i``)
HN_FLT_CNTn           0x070  RO      n < 4, at 0x070 + 4n: four 8-bit counts, source 4n + i in
                                     bits [8i+7:8i]; sources >= FLT_N read 0
HN_PORTCFGn           0x100  RW      n < N_CCP, at 0x100 + 4n: [0] CLASS, reset
                                     ``CCP_RC_MASK[n]``; [7:4] WEIGHT, reset 1
                                     (``cfg_port_class_o``, ``cfg_port_weight_o``); n >= N_CCP:
                                     PSLVERR
====================  =====  ======  ===========================================================

Bits outside the fields read as zero and ignore writes. PSTRB is honoured per byte on every
writable register (a field bit changes only when the strobe of its byte is set); on the W1C,
W1S and HN_ISO_CLR fields a bit acts when its write-data bit and its byte's strobe are both set.

PSLVERR (and nothing changes) for: an address that is not in the map, including any address
with PADDR[1:0] not zero; HN_PORTCFGn with n >= N_CCP; a write to HN_ID, HN_CFG_INFO0,
HN_CFG_INFO1, HN_STATUS, HN_CRD_STATUS, HN_FLT_LOG0-2, HN_ISO_SWEEP or HN_FLT_CNTn; the
refused HN_MODE, HN_PORTCFGn, HN_ERRINJ and HN_ISO_CLR writes (``doc/registers.rst``, Errors);
an access that the crossing answers during a reset of the core domain (`The crossing`_). A read
that completes with PSLVERR and every write return PRDATA 0.

HN_FLT_STATUS, the logs, HN_FLT_OVF, HN_FLT_CNTn, HN_ERRINJ and HN_ISO are registers of the
safety manager (``doc/units/safety.rst``): a read takes its view in the decode cycle; a write
sends it the byte-masked new value (or the bits to clear or set) as a pulse in the decode
cycle, so the register changes in the next cycle, like this block's own registers.
``irq_fault`` and ``fault_n`` are driven by the safety manager.

Pipelining and Latency
----------------------

- An APB access: about 7 APB cycles at 100/500 MHz (see `The crossing`_).
- A write takes effect on ``cfg_*`` in the core cycle after the decode cycle; the write's PREADY
  comes after that, so software that has seen its write complete knows the core sees the new
  value.
- A fault event in core cycle t: HN_FLT_STATUS set at t+1, ``irq_fault`` / ``fault_n`` at
  t+2 (safety manager).

Ordering and Stalls
-------------------

- One access at a time, completed in order. PREADY is low until the response is back.
- The core side never stalls an access on core traffic: configuration and status are plain
  registers and inputs.
- A reset of either domain alone: `The crossing`_.

Storage
-------

From the declarations; soc-cluster (N_CCP 8):

==================================  ============================================================
Structure                           Flops
==================================  ============================================================
APB side                            none of its own (the crossing's requester side)
Crossing                            49 request word + 33 response word on each side; APB side
                                    (reset): 2 link state, 2 state, 1 abort, 4 levels, 4 wait
                                    count; core side (reset): 2 link state, 2 state, 4 levels,
                                    3 toggle count, 1 last toggle, 2 warm-up; synchronizers of
                                    2 x 4 flops in each domain (reset)
Core sequencing                     1 state (reset) + 49 request capture
Registers                           1 EN + 1 ISO_AUTO + 2 PROTO + 96 timeouts + 12 FLT_EN +
                                    12 FLT_FATAL + 8 x 5 HN_PORTCFGn (reset)
==================================  ============================================================

Known weaknesses
----------------

- PPROT is not decoded (no secure or privileged registers exist).
- An APB master that drops PSEL before PREADY (a protocol violation) leaves the block in DONE;
  the next transfer's access phase then completes at once with the old response.
- An access in flight during a core reset may have been executed before the reset and is still
  answered PSLVERR, or, if the APB side saw its acknowledge before it saw the core side down,
  with that response, OKAY included; either way its effect on the core registers is cleared by
  the reset (a write pulse to the safety manager, which also resets with ``rst_n``, likewise).
- After a core reset a transfer that starts before the APB side has seen the core side down
  (about three APB cycles) is raised and then answered PSLVERR; one that starts while it sees
  the core side in reset is answered PSLVERR at once; one that starts after the APB side has
  seen the release waits up to about six to eight APB cycles (counted from the release) for
  the core side to be up.
- With a core clock slower than the APB clock or within about a factor of two of it, the
  core side can miss changes of the APB side's toggle (two changes between two of its samples,
  or a change resolved late at its only sample of that level; in an even ratio, none for a long
  time), so its return after a core reset can take much longer than the figures above, and
  transfers are answered PSLVERR meanwhile (after the 12-cycle wait). At the stated 100/500 MHz
  it sees every change.

Not built yet
-------------

- Bound checkers for the APB port and the crossing (``dv/assertions/``).

Verification
------------

This revision (the crossing's reset handshakes: the core side's return by toggle count, the
APB side's phase handshake, the running flag, no abort flag across): ``make lint-edge-pair``,
``make lint-format`` and ``make elab-edge-pair`` passed; edge-pair reg_core_reset,
reg_apb_reset and reg_map pass (reg_access, reg_driver, reg_driver_selftest and soc-cluster
were not run on it alone). The crossing's proofs (Test plan, Formal proofs of control blocks),
with their properties following the rows above: every task of cdc_rr, cdc_rr_core1,
cdc_rr_apb1, cdc_rr_r4, cdc_rr_core1_r4, cdc_rr_apb1_r4 and cdc_rr_live_r4 is proved, and
cdc_rr_cover and cdc_rr_r4_cover reach every cover point. The crossing's random bench
(``make formal-cdc-sim``): stated_ratio and any_ratio pass 100 of 100 seeds each; at any
ratio the bench allows the aborts of a transfer that waits for the core side's return from
the earliest time this page allows them, so it does not bound that return (Known
weaknesses).

Earlier revision (the crossing ``ehn_cdc_rr``, the new registers and fields); the tests of the
core-reset cases and of the new registers are written by others from this page:

- ``make lint`` parts (Verilator ``-Wall`` and slang in both configurations, Verible format,
  the C check, the register description check ``gen_regmap.py --check``) and Yosys
  elaboration of both configurations passed on the RTL as committed.
- Edge-pair top-level tests (``dv/run.py --config edge-pair``): reg_map, reg_access,
  reg_apb_reset (the APB reset alone, idle and mid-access, then reads that return the right
  words), reg_bringup, reg_mode_lock, reg_driver and reg_driver_selftest pass. The register
  model's self-test (``dv/tests/selftest/test_regmodel.py``) fails in two cases that follow
  the earlier map: HN_ID 0x45480100 and a 10-bit HN_FLT_EN.
- A development check (Icarus, not committed) of ``ehn_regs`` alone, 3,000 rounds of a write
  of HN_TMO_REQ with a core reset (2 to 32 ns) or an APB reset (20 to 50 ns) at a random time
  from 0 to 127 ns after the write's start, then reads of HN_TMO_REQ and HN_ID: no hang, no
  stale word, HN_ID always right or PSLVERR, and after every core reset that ended after the
  write's request level rose, HN_TMO_REQ read its reset value (the write was not executed
  after the reset); about 750 rounds of each reset kind. Run at 100/500 MHz and again with
  the APB clock faster than the core clock (250/100 MHz): both clean.
- Not run: synthesis and timing of the crossing and its SDC exceptions; soc-cluster
  simulations.

Earlier revisions:

Run on this unit so far (the unit's tests are written by others from the specification):

- Verilator 5.052 ``--lint-only -Wall`` and slang on ``ehn_regs`` with the soc-cluster and
  edge-pair parameters: no warnings (the waivers in the source name their reason).
- Verible format check: passes. Yosys 0.69 ``read_slang``, ``hierarchy -check``, ``proc``,
  ``check -assert``, no ``$dlatch``: passes for both configurations.
- A smoke run (Verilator, not committed) in both configurations with a 100 MHz APB clock and a
  500 MHz core clock, built with ``--x-assign unique --x-initial unique`` and run with random
  initial state: identification and reset values of every built
  register (expected values typed from ``doc/registers.rst``); PSLVERR for unlisted, unbuilt,
  misaligned and out-of-range addresses and for writes to read-only registers, with the value
  unchanged; the bring-up sequence of the requirements and its ``cfg_*`` outputs; PSTRB on
  HN_TMO_MEM and HN_FLT_EN; fault event, HN_FLT_STATUS, write-one-to-clear, ``irq_fault_o``
  and ``fault_n_o`` for a fatal and a non-fatal source; a disabled source ignored. All passed.
- ``sw/ehn_drv.c`` compiles with ``gcc -std=c11 -Wall -Wextra -Werror -fsyntax-only``
  (``make lint-sw``; the generated header needs C11 for its ``static_assert``). The driver's
  fault-log, injection self-test and isolation calls address registers that are not built yet
  (PSLVERR): they have not been run against the RTL.
- The refusal of HN_MODE and HN_PORTCFGn.CLASS changes while HN_CTRL.EN is 1 or the tracker
  is not idle, and of PROTO 3, was added after the smoke run above; it passes lint and elab and
  the top-level register tests (reg_access, reg_bringup) in edge-pair; the refusal is
  exercised by reg_mode_lock.
- With the safety manager's registers moved out (HN_FLT_STATUS, HN_FLT_LOG0-2, HN_FLT_OVF,
  HN_ERRINJ, HN_ISO decoded here, kept in ``ehn_sm``) and HN_CTRL.ISO_AUTO added: lint (both
  configurations, format, C check, generated-file checks), elab (both), and the edge-pair
  top-level tests reg_access, reg_bringup, read_miss and random_mix pass. A development smoke
  run over APB in edge-pair (not committed; the register tests are written by others from
  ``doc/registers.rst``) read 0 from HN_FLT_LOG0-2, HN_FLT_OVF, HN_ERRINJ and HN_ISO after
  reset, saw PSLVERR for a write to HN_FLT_LOG0, for HN_ERRINJ SEL 7 and for CCP_PAR with
  PORT 2 (N_CCP 2) with the value unchanged, read back HN_ERRINJ SF_DBL and CCP_PAR port 1,
  HN_ISO 0x3 after a write of 0xFFFF, HN_CTRL.ISO_AUTO, and HN_FLT_OVF 0 after a write of 3.
  All passed. No fault was raised in that run (logs with content were checked only in the
  safety manager's own development check, ``doc/units/safety.rst``).

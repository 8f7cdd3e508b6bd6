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
``ehn_regs``       Parameter checks; the APB side, two ``ehn_cdc_hs`` crossings and the
                   core-side register file.
``ehn_regs_apb``   APB4 transfer sequencing in the ``apb_pclk`` domain.
``ehn_regs_core``  Register file, decode, read data and the write pulses to the safety
                   manager in the ``clk`` domain.
=================  ===========================================================================

Signal prefixes: ``rg_`` (``ehn_regs``), ``ap_`` (APB side), ``cr_`` and ``rq_`` (core side
sequencing and the captured access); ``_q`` / ``_d`` a register and its next value.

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
                                     ``ehn_top``)
``apb_psel_i`` .. ``pprot``  in      APB4 request: PSEL, PENABLE, PWRITE, PADDR (12), PWDATA,
                                     PSTRB, PPROT (not decoded)
``apb_prdata_o`` ..          out     APB4 response: PRDATA, PREADY, PSLVERR
``clk``, ``rst_n``           in      core clock and reset
``cfg_*``                    out     configuration registers (core domain): HN_CTRL.EN and
                                     ISO_AUTO, HN_MODE.PROTO, HN_PORTCFGn.CLASS and WEIGHT,
                                     the three timeouts, HN_FLT_EN, HN_FLT_FATAL
``sts_idle_i``               in      tracker empty (HN_STATUS.IDLE)
``rg_*_o``                   out     writes to the safety manager's registers, decode-cycle
                                     pulses with the byte-masked new value: HN_FLT_STATUS
                                     bits to clear, HN_FLT_OVF.OVF clear, CLR_LOG, HN_ERRINJ
                                     SEL and PORT, HN_ISO (``doc/units/safety.rst``)
``sm_*_i``                   in      the safety manager's register views: HN_FLT_STATUS,
                                     HN_FLT_LOG0-2, HN_FLT_OVF.OVF, HN_ERRINJ, HN_ISO
===========================  ======  ===========================================================

The crossing
------------

An access is carried as a request word {write, address, write data, strobes} (49 bits) from
the APB domain to the core domain and answered by a response word {error, read data}
(33 bits) back. Each word crosses through its own ``ehn_cdc_hs``: a two-phase handshake in
which only the request and acknowledge toggles are synchronized (``ehn_sync``) and the payload
is a register of the source domain that does not change until the acknowledge has returned.
No other signal crosses between the domains.

Who holds what:

- APB side (``ehn_regs_apb``): captures the request in the setup cycle of a transfer (PSEL
  high, state IDLE) and holds it until the response has arrived; offers it to the request
  crossing (state REQ); waits for the response crossing (state WAIT) and captures the response;
  raises PREADY (state DONE) with PRDATA and PSLVERR from that capture until the access phase
  ends the transfer. PREADY is a decode of the state register and is low in every other cycle.
- Request crossing: its source register holds the request word from its source handshake until
  the core side has taken it and the acknowledge has come back.
- Core side (``ehn_regs_core``): takes the request word when idle (cycle 1) into its own
  register, decodes it and applies a write in the next cycle (cycle 2; the response register is
  written in the same cycle), and offers the response from cycle 3 until the response crossing
  takes it. It then takes the next request.
- Response crossing: its source register holds the response word until the APB side has taken
  it.

Cycles per access, in each clock (two-flop synchronizers, so two to three destination edges per
crossing):

=====================  ==================================================================
Step                   Cycles
=====================  ==================================================================
APB setup (capture)    1 APB cycle
APB REQ                1 APB cycle (the request crossing is idle between accesses)
request crossing       2 to 3 core edges
core take, decode,     3 core cycles
offer
response crossing      2 to 3 APB edges
APB WAIT to DONE       1 APB cycle, then PREADY high for the closing access-phase cycle
=====================  ==================================================================

With 100 MHz APB and 500 MHz core clocks the core part (about 6 core cycles, 12 ns) fits in
about 1.2 APB cycles; a smoke run measured every read and write at 7 APB cycles from the setup
cycle to the cycle with PREADY high (five wait states). Accesses are one at a time; the next
transfer's setup cycle may follow the closing cycle directly.

Register table as built
-----------------------

====================  =====  ======  ===========================================================
Register              Addr   Access  As built
====================  =====  ======  ===========================================================
HN_ID                 0x000  RO      0x45480100
HN_CFG_INFO0          0x004  RO      [4:0] N_CCP, [11:8] N_IOP, [18:16] N_MEM, [27:24]
                                     log2(TRK_DEPTH); soc-cluster 0x07020408, edge-pair
                                     0x04010102
HN_CFG_INFO1          0x008  RO      [3:0] log2(SF_SETS), [12:8] SF_WAYS, [23:16] IOP_DATA_W/8,
                                     [29:24] PA_W; soc-cluster 0x2810100B, edge-pair 0x28080406
HN_CTRL               0x010  RW      [0] EN, reset 0 (``cfg_en_o``); [1] ISO_AUTO, reset 0
                                     (``cfg_iso_auto_o``)
HN_MODE               0x014  RW      [1:0] PROTO, reset 0 (``cfg_proto_o``); a write of 3, or a
                                     change while EN is 1 or the tracker is busy, is refused
HN_STATUS             0x018  RO      [0] IDLE = ``sts_idle_i`` in the decode cycle
HN_TMO_SNP            0x020  RW      [31:0], reset 4096 (``cfg_tmo_snp_o``), stored only
HN_TMO_REQ            0x024  RW      [31:0], reset 65536 (``cfg_tmo_req_o``), stored only
HN_TMO_MEM            0x028  RW      [31:0], reset 4096 (``cfg_tmo_mem_o``), stored only
HN_FLT_EN             0x030  RW      [9:0], reset 0 (``cfg_flt_en_o``)
HN_FLT_STATUS         0x034  W1C     [9:0] sticky, reset 0, kept in the safety manager
HN_FLT_FATAL          0x038  RW      [9:0], reset 0x208 (SF_UNCORR, DIR_STATE)
                                     (``cfg_flt_fatal_o``)
HN_FLT_LOG0           0x040  RO      [1:0] CLASS, [7:4] SRC, [12:8] PORT, [22:16] TRK,
                                     [31] VALID; reset 0 (safety manager)
HN_FLT_LOG1           0x044  RO      address [31:0], reset 0
HN_FLT_LOG2           0x048  RO      [19:0] address [51:32], reset 0
HN_FLT_OVF            0x04C  RW      [0] OVF W1C, [1] CLR_LOG write 1 (reads 0)
HN_ERRINJ             0x050  RW      [3:0] SEL, [11:8] PORT, reset 0; SEL 5 to 15, or
                                     CCP_PAR with PORT >= N_CCP: PSLVERR
HN_ISO                0x060  RW      [N_CCP-1:0] PORTS, reset 0; bits above N_CCP read 0
HN_PORTCFGn           0x100  RW      n < N_CCP, at 0x100 + 4n: [0] CLASS, reset
                                     ``CCP_RC_MASK[n]``; [7:4] WEIGHT, reset 1
                                     (``cfg_port_class_o``, ``cfg_port_weight_o``); n >= N_CCP:
                                     PSLVERR
====================  =====  ======  ===========================================================

Bits outside the fields read as zero and ignore writes. PSTRB is honoured per byte on every
writable register (a field bit changes only when the strobe of its byte is set); on HN_FLT_STATUS
a status bit is cleared when its write-data bit and its byte's strobe are both set.

PSLVERR (and nothing changes) for: an address that is not in the map, including any address
with PADDR[1:0] not zero; HN_PORTCFGn with n >= N_CCP; a write to HN_ID, HN_CFG_INFO0,
HN_CFG_INFO1, HN_STATUS or HN_FLT_LOG0-2; the refused HN_MODE, HN_PORTCFGn and HN_ERRINJ
writes (``doc/registers.rst``, Errors). A read that completes with PSLVERR and every write
return PRDATA 0.

HN_FLT_STATUS, the logs, HN_FLT_OVF, HN_ERRINJ and HN_ISO are registers of the safety manager
(``doc/units/safety.rst``): a read takes its view in the decode cycle; a write sends it the
byte-masked new value (or the bits to clear) as a pulse in the decode cycle, so the register
changes in the next cycle, like this block's own registers. ``irq_fault`` and ``fault_n`` are
driven by the safety manager.

Pipelining and Latency
----------------------

- An APB access: 7 APB cycles at 100/500 MHz (see `The crossing`_).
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
- The core side of both crossings and the core-side access sequencing reset with the core reset
  and with the APB reset synchronized to ``clk`` (``u_xing_rst``), so an APB reset alone
  returns both sides of each handshake to their matched reset state: no access is replayed and
  no stale response is returned. The registers keep the core reset only. A core reset alone
  during an access resets only the core side: the access in flight is then executed once more
  on the reset register file (the APB side is not reset by the core reset, so that an APB
  transfer in progress is still completed).

Storage
-------

From the declarations; soc-cluster (N_CCP 8):

==================================  ============================================================
Structure                           Flops
==================================  ============================================================
APB side                            2 state (reset) + 49 request + 33 response
Request crossing                    49 payload + toggles and synchronizers
Response crossing                   33 payload + toggles and synchronizers
Core sequencing                     2 state (reset) + 49 request + 33 response
Registers                           1 EN + 1 ISO_AUTO + 2 PROTO + 96 timeouts + 10 FLT_EN +
                                    10 FLT_FATAL + 8 x 5 HN_PORTCFGn (reset)
==================================  ============================================================

Before the safety manager's registers moved out, Yosys (``proc``, ``flatten``, ``techmap``)
counted 433 flops in soc-cluster and 403 in edge-pair; not recounted since.

Known weaknesses
----------------

- PPROT is not decoded (no secure or privileged registers exist).
- An APB master that drops PSEL before PREADY (a protocol violation) leaves the block in DONE;
  the next transfer's access phase then completes at once with the old response.
- The reset value 0x208 of HN_FLT_FATAL is a local constant of ``ehn_regs_core`` built from the
  fault-source positions; the shared register-map include has no name for it.
- The safety manager keeps one sticky bit per source and no count.

Not built yet
-------------

- Bound checkers for the APB port and the crossings (``dv/assertions/``).

Verification
------------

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

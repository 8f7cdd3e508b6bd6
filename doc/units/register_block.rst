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
``ehn_regs_core``  Register file, decode, read data and fault outputs in the ``clk`` domain.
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
``cfg_*``                    out     configuration registers (core domain): HN_CTRL.EN,
                                     HN_MODE.PROTO, HN_PORTCFGn.CLASS and WEIGHT, the three
                                     timeouts, HN_FLT_EN
``sts_idle_i``               in      tracker empty (HN_STATUS.IDLE)
``flt_event_i``              in      FLT_N fault event pulses, one bit per source
``irq_fault_o``              out     high while any HN_FLT_STATUS bit is set (registered)
``fault_n_o``                out     low while a bit set in both HN_FLT_STATUS and
                                     HN_FLT_FATAL is set (registered, high out of reset)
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
HN_CTRL               0x010  RW      [0] EN, reset 0 (``cfg_en_o``)
HN_MODE               0x014  RW      [1:0] PROTO, reset 0 (``cfg_proto_o``); a write of 3, or a
                                     change while EN is 1 or the tracker is busy, is refused
HN_STATUS             0x018  RO      [0] IDLE = ``sts_idle_i`` in the decode cycle
HN_TMO_SNP            0x020  RW      [31:0], reset 4096 (``cfg_tmo_snp_o``), stored only
HN_TMO_REQ            0x024  RW      [31:0], reset 65536 (``cfg_tmo_req_o``), stored only
HN_TMO_MEM            0x028  RW      [31:0], reset 4096 (``cfg_tmo_mem_o``), stored only
HN_FLT_EN             0x030  RW      [9:0], reset 0 (``cfg_flt_en_o``)
HN_FLT_STATUS         0x034  W1C     [9:0] sticky, reset 0
HN_FLT_FATAL          0x038  RW      [9:0], reset 0x208 (SF_UNCORR, DIR_STATE)
HN_FLT_LOG0           0x040  --      not built: every access completes with PSLVERR
HN_FLT_LOG1           0x044  --      not built: PSLVERR
HN_FLT_LOG2           0x048  --      not built: PSLVERR
HN_FLT_OVF            0x04C  --      not built: PSLVERR
HN_ERRINJ             0x050  --      not built: PSLVERR
HN_ISO                0x060  --      not built: PSLVERR
HN_PORTCFGn           0x100  RW      n < N_CCP, at 0x100 + 4n: [0] CLASS, reset
                                     ``CCP_RC_MASK[n]``; [7:4] WEIGHT, reset 1
                                     (``cfg_port_class_o``, ``cfg_port_weight_o``); n >= N_CCP:
                                     PSLVERR
====================  =====  ======  ===========================================================

Bits outside the fields read as zero and ignore writes. PSTRB is honoured per byte on every
writable register (a field bit changes only when the strobe of its byte is set); on HN_FLT_STATUS
a status bit is cleared when its write-data bit and its byte's strobe are both set.

PSLVERR (and nothing changes) for: an address that is not in the map, including any address
with PADDR[1:0] not zero; the registers that are not built (software must not mistake them for
working ones that read zero); HN_PORTCFGn with n >= N_CCP; a write to HN_ID, HN_CFG_INFO0,
HN_CFG_INFO1 or HN_STATUS. A read that completes with PSLVERR and every write return PRDATA 0.

HN_FLT_STATUS: bit k is set in a cycle in which ``flt_event_i[k]`` and HN_FLT_EN[k] are both
high, and cleared by a write of 1; when a set and a clear meet in one cycle the set wins, so no
event is lost. ``irq_fault_o`` and ``fault_n_o`` are registered from the status register and
follow it one cycle later (an event in cycle t shows on them in t+2).

Pipelining and Latency
----------------------

- An APB access: 7 APB cycles at 100/500 MHz (see `The crossing`_).
- A write takes effect on ``cfg_*`` in the core cycle after the decode cycle; the write's PREADY
  comes after that, so software that has seen its write complete knows the core sees the new
  value.
- A fault event in core cycle t: HN_FLT_STATUS set at t+1, ``irq_fault_o`` / ``fault_n_o`` at
  t+2.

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
Registers                           1 EN + 2 PROTO + 96 timeouts + 10 FLT_EN + 10 FLT_FATAL +
                                    10 FLT_STATUS + 8 x 5 HN_PORTCFGn (reset)
Fault outputs                       2 (reset)
==================================  ============================================================

Yosys (``proc``, ``flatten``, ``techmap``) counts 433 flops in soc-cluster and 403 in
edge-pair.

Known weaknesses
----------------

- PPROT is not decoded (no secure or privileged registers exist).
- An APB master that drops PSEL before PREADY (a protocol violation) leaves the block in DONE;
  the next transfer's access phase then completes at once with the old response.
- The reset value 0x208 of HN_FLT_FATAL is a local constant of ``ehn_regs_core`` built from the
  fault-source positions; the shared register-map include has no name for it.
- Fault events from several units are ORed per source before they reach the block; the block
  keeps one sticky bit per source and no count.

Not built yet
-------------

- Fault logs, overflow, error injection and port isolation (HN_FLT_LOG0 to HN_ISO): they wait
  for the safety manager and answer PSLVERR until then.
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

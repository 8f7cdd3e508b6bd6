Integration guide
=================

Instantiation
-------------

::

   ehn_top #(
     .N_CCP(8), .N_IOP(4), .N_MEM(2), .TRK_DEPTH(128), .SF_SETS(2048), .SF_WAYS(16)
   ) u_hn (
     .clk (core_clk), .rst_n (core_rst_n),
     .apb_pclk (pclk), .apb_presetn (presetn),
     ...
   );

Parameters and their legal ranges are in ``doc/architecture.rst``; an illegal value stops
elaboration with a message naming the parameter. ``IOP_DATA_W`` (64 or 128), ``IOP_ID_W``,
``IOP_ADDR_W`` (48: I/O addresses at or above 2^PA_W are answered DECERR),
``PA_W`` and ``CCP_RC_MASK`` have defaults suited to the main configuration.

Sources: ``rtl/ehn_top.f`` lists every synthesizable file with ``+incdir+rtl/include``; paths
are relative to the repository root. Simulation also reads ``rtl/common/common_sim.f`` (the
project's models of the ASAP7 SRAM macros that the RAM wrappers instantiate when an array is
larger than 4,096 bits); synthesis reads those macros as black boxes from the platform's
liberty and LEF files (``syn/config.mk``).

Vector ports
------------

Every per-port signal is a vector over ports: coherent port ``n`` of a field of width ``W`` is
``[n*W +: W]``; likewise the I/O ports and the memory ports.

Clocks and resets
-----------------

- ``clk``: core clock, 500 MHz. ``apb_pclk``: APB clock, 100 MHz, asynchronous to ``clk``.
- ``rst_n`` and ``apb_presetn``: active low; assertion may be asynchronous; release is
  synchronized inside (two flops per domain). Either may be asserted alone (the register
  block's crossing answers an access in flight during a core reset with PSLVERR and never
  executes one twice, ``doc/units/register_block.rst``, The crossing); hold a reset low for at
  least 4 cycles of the slower clock. After reset the snoop filter clears itself (a sweep of its sets; the tracker
  accepts no request until it is done) and HN_CTRL.EN is 0.
- The only clock-domain crossing is inside the register block (request/acknowledge handshake);
  there is no path from APB flops to core flops other than through ``ehn_cdc_rr``.

Bring-up
--------

1. Release reset; read HN_ID (0x45480200) and HN_CFG_INFO0/1 to confirm the configuration.
2. HN_MODE.PROTO (MESI, MOESI or MESIF); HN_PORTCFGn.CLASS for release-consistency ports and
   HN_PORTCFGn.WEIGHT; HN_TMO_*; HN_FLT_EN and HN_FLT_FATAL.
3. HN_CTRL.EN = 1. Requests are admitted from then on.

HN_MODE is changed only while HN_CTRL.EN = 0 and no client holds a line (the register block
refuses a change with PSLVERR while EN is 1 or a tracker entry is in use). ``sw/ehn_drv.c``
holds a bring-up routine with these steps, and fault-log, error-injection and isolation calls
for the registers of the safety manager (not yet built).

Requirements on the connected agents
------------------------------------

- Coherent clients follow ``doc/coherent_port.rst``, including its ordering rules (at most two
  requests with data outstanding, one request per line, answers that never wait for requests).
- Memory slaves: AXI4 with at least ``MEM_ID_W`` (8) ID bits; read data of different IDs must not
  be interleaved within a burst (see the known issues); the home issues two-beat INCR bursts of 32
  bytes per beat, line aligned, and writes with AWUSER[0] set when the line is poisoned.

Fault outputs
-------------

``irq_fault_o`` is high while any HN_FLT_STATUS bit is set; ``fault_n_o`` is low while a status
bit that HN_FLT_FATAL marks fatal is set. Both are core-domain registers.

Common cells
============

The common cells in ``rtl/common/`` are the only place where the design meets a technology
cell (RAM macro, clock gate) or crosses a clock or reset domain. ``rtl/common/common.f`` lists
the synthesizable cells; ``rtl/common/common_sim.f`` lists the simulation models of the ASAP7
RAM macros, which simulation and lint read and synthesis does not (it reads the macros as
black boxes from their liberty files). Every valid/ready channel in this page follows the
block rule: valid does not depend on ready, and valid and payload are held until ready.
The bound checkers are in ``dv/assertions/common/`` (see `Bound checkers`_).

Arrays of logic run at the stated 500 MHz clock: the priority encoder and arbiters are
parallel-prefix trees, never carry or priority chains, and the SECDED cells are one XOR tree
per check bit. No cell has a combinational path from a ready input to a valid output.

ehn_fifo
--------

Configuration: ``WIDTH`` (1 or more), ``DEPTH`` (1 to 1024).

Ports: ``clk``, ``rst_n``; write channel ``in_valid_i``, ``in_ready_o``, ``in_data_i``; read
channel ``out_valid_o``, ``out_ready_i``, ``out_data_o``; ``count_o``
(``$clog2(DEPTH+1)`` bits, stored words).

Pipelining and Latency: a word written in cycle t is at the output in cycle t+1; there is no
same-cycle bypass. ``in_ready_o`` (not full), ``out_valid_o`` (not empty) and ``count_o`` are
registers. Storage is one register per entry with one-hot read and write pointers, so the
read path is an AND-OR of ``clog2(DEPTH)`` levels and no memory array is inferred.

Ordering and Stalls: first in, first out. A full FIFO does not take a word in a cycle in which
one leaves (``in_ready_o`` is registered), so ``DEPTH`` >= 2 sustains one word per cycle and
``DEPTH`` = 1 sustains one word every two cycles.

ehn_pipe_reg
------------

Configuration: ``WIDTH``.

Ports: ``clk``, ``rst_n``, ``in_valid_i``, ``in_ready_o``, ``in_data_i``, ``out_valid_o``,
``out_ready_i``, ``out_data_o``.

Pipelining and Latency: one register stage, one cycle. ``in_ready_o = !out_valid_o |
out_ready_i`` is combinational from ``out_ready_i``.

Ordering and Stalls: in order; full throughput; a stall holds the output word.

ehn_skid
--------

Configuration: ``WIDTH``.

Ports: as ``ehn_pipe_reg``.

Pipelining and Latency: an output register and a skid register. One cycle of latency (two for
a word that waited in the skid register). ``in_ready_o`` is the registered "skid register
empty", so the ready path is cut.

Ordering and Stalls: in order. Full throughput while ``out_ready_i`` is high; the word that
arrives in the first cycle of a stall goes to the skid register and ``in_ready_o`` falls in the
next cycle.

ehn_rr_arb
----------

Configuration: ``N`` (1 to 256).

Ports: ``clk``, ``rst_n``, ``req_i`` [N], ``take_i``, ``gnt_o`` [N] (one-hot or zero),
``gnt_idx_o`` (``$clog2(N)`` bits, 1 bit when N is 1).

Pipelining and Latency: the grant is combinational from ``req_i`` and a registered priority
mask. Masked/unmasked double priority: the lowest request enabled by the mask wins, or the
lowest request of all when no enabled requester asks. Each select is a parallel-prefix OR
(``ehn_first_one``), about ``clog2(N) + 3`` gate levels to ``gnt_o``; ``gnt_idx_o`` adds an OR
tree of ``clog2(N)`` levels (``ehn_onehot_enc``).

Ordering and Stalls: when ``take_i`` is high with a grant, the mask becomes "positions above the
granted one", so every requester is granted within N takes. Without ``take_i`` the priority
holds and the grant may change with ``req_i``.

ehn_wrr_arb
-----------

Configuration: ``N`` (1 to 256), ``WEIGHT_W`` (1 to 16).

Ports: ``clk``, ``rst_n``, ``req_i`` [N], ``weight_i`` [N*WEIGHT_W] (requester i in bits
``[i*WEIGHT_W +: WEIGHT_W]``), ``take_i``, ``gnt_o`` [N], ``gnt_idx_o``.

Pipelining and Latency: as ``ehn_rr_arb``, plus a registered turn holder (one-hot) and take
count. Whether a take ends the turn is computed for every requester in parallel with the grant
tree and selected by the grant, so the weight compare is not in series with the grant.

Ordering and Stalls: a requester keeps the grant for up to its weight (0 counts as 1)
consecutive takes while it requests; after its last take, or when it stops requesting and
another requester is taken, priority moves past it. A holder that stops requesting while no
take happens keeps its remaining turn.

ehn_prio_enc and ehn_onehot_enc
-------------------------------

Configuration: ``N``.

Ports: ``ehn_prio_enc``: ``req_i`` [N], ``valid_o``, ``idx_o`` (lowest set index, 0 when none).
``ehn_onehot_enc``: ``onehot_i`` [N], ``idx_o``.

Pipelining and Latency: combinational. The priority encoder is a parallel-prefix lowest-bit
select followed by the one-hot encoder: about ``2*clog2(N) + 1`` levels, 15 for N = 128. The
one-hot encoder is one OR tree per index bit; a multi-hot input gives the OR of the indices
(the bound checker flags it).

Ordering and Stalls: none.

ehn_parity
----------

Configuration: ``WIDTH``. Ports: ``data_i``, ``par_o`` (XOR of ``data_i``: even parity).
Pipelining and Latency: combinational XOR tree. Ordering and Stalls: none.

ehn_secded_enc and ehn_secded_dec
---------------------------------

Configuration: ``DATA_W`` (8 to 1024). ``ECC_W = ehn_secded_ecc_w(DATA_W)`` from
``rtl/include/ehn_secded.vh``: the smallest r with 2^(r-1) - r >= DATA_W (5 check bits for 8
data bits, 8 for 64, 11 for 768, 12 for 1024). Both modules use non-ANSI port declarations
because their port widths come from that include.

Ports: encoder ``data_i`` [DATA_W], ``code_o`` [DATA_W+ECC_W] = {check bits, data}. Decoder
``code_i``, ``data_o``, ``syndrome_o`` [ECC_W], ``err_corr_o``, ``err_uncorr_o``.

Code: Hsiao. The column of data bit j in the parity-check matrix is the j-th vector of odd
weight 3 or more, taking all weight-3 vectors first, then weight 5 and so on, each weight in
increasing numeric order (constant function ``ehn_secded_hmatrix``). Check bits have unit
columns. The decoder corrects a syndrome equal to a data column (flips that bit) or to a unit
vector (a check bit was wrong; the data is already right), and sets ``err_corr_o`` for both.
Any other non-zero syndrome, which includes every double error (even weight), sets
``err_uncorr_o`` and passes the data uncorrected.

Pipelining and Latency: combinational. Each check bit is a balanced XOR tree of about
``3*DATA_W/ECC_W`` inputs (9 XOR levels at 768 data bits); the decoder adds an ``ECC_W``-input
compare per column and the correcting XOR, with the flags' OR tree in parallel. Callers
register before and after the decoder.

Ordering and Stalls: none.

ehn_ram_1p
----------

Configuration: ``DEPTH`` (2 to 65536), ``WIDTH`` (1 to 4096), ``MAX_FLOP_BITS`` (1 to 4096,
default 2,048: the largest array kept as flops, see `RAM mapping`_).

Ports: ``clk``, ``en_i``, ``we_i``, ``addr_i`` (``$clog2(DEPTH)`` bits), ``wdata_i``,
``rdata_o``. No write mask.

Pipelining and Latency: one access per cycle. ``en_i & !we_i`` reads, and ``rdata_o`` holds the
word in the next cycle. ``en_i & we_i`` writes and does not read: after a write cycle (and after
any cycle without a read) ``rdata_o`` is undefined. The flop array and the macro models keep
the last read word, but a caller must register the word if it needs it later. A write and a
read of the same port cannot happen in the same cycle.

Ordering and Stalls: always ready; a read after a write to the same address returns the
written word.

ehn_ram_2p
----------

Configuration: ``DEPTH`` (2 to 65536), ``WIDTH`` (1 to 4096), ``MAX_FLOP_BITS`` (1 to 4096,
default 2,048: the largest array kept as flops, see `RAM mapping`_).

Ports: ``clk``; read port ``rd_en_i``, ``rd_addr_i``, ``rd_data_o``; write port ``wr_en_i``,
``wr_addr_i``, ``wr_data_i``.

Pipelining and Latency: ``rd_data_o`` holds the word one cycle after ``rd_en_i`` (undefined
after a cycle without a read). A read of the address written in the same cycle returns
undefined data: the caller bypasses the write data. A read in a later cycle returns it.

Ordering and Stalls: always ready.

RAM mapping
-----------

Arrays of at most ``MAX_FLOP_BITS`` bits (``DEPTH * WIDTH``) are a flop array (no reset;
datapath). The default is 2,048 bits, the project's rule that arrays over 2,048 bits sit in RAM
macros; a caller may pass up to 4,096, the largest memory the flow accepts as flops (no
instance of the block passes it: every array of both configurations follows the rule). The
parameter changes only the flops-or-macros decision: the macro kind and tiling of an array in
macros are the same for any value. Larger arrays are tiled from one ASAP7 macro kind in width
and depth by
a generate loop; the wrapper picks the kind at elaboration with the least total footprint,
counting each macro as its LEF size plus the flow's 2 um placement halo on every side, and
the fewest tiles on a tie. Depth tiles are selected by the high address bits (macro depths
are powers of two); the read row is registered with the read and selects the row's output
through an AND-OR. Write data is padded with zeros to whole macros; an array shallower than
the macro uses the macro's low words (the address is zero-extended). ``ehn_ram_1p`` uses the
one-port fakeram macros (``fakeram7_*``, ``fakeram_*``: pins ``clk``, ``ce_in``, ``we_in``,
``addr_in``, ``wd_in``, ``rd_out``); ``ehn_ram_2p`` uses the 1R1W fakeregfile macros (pins
``wclk``, ``rclk``, ``wen_in``, ``ren_in``, ``waddr_in``, ``raddr_in``, ``wdata_in``,
``wmask_in`` tied high, ``rdata_out``). The simulation models are written from the LEF pin
names in ``rtl/common/tech/asap7/``; the enables and the write mask are taken as active high.

Mappings obtained by elaborating the wrappers with Yosys (the configuration arrays are
instantiated by their units; rows below are the shapes the units use or were checked):

==========  ===========================  =====  =====  ==============================  =====
Cell        Array (DEPTH x WIDTH)        Bits   Use    Macro                           Tiles
==========  ===========================  =====  =====  ==============================  =====
ehn_ram_1p  256 x 700 to 256 x 768       179k+  --     fakeram7_256x256 (1 x 3)        3
ehn_ram_1p  256 x 769 to 256 x 800       197k+  --     fakeram_256x64 (1 x 13)         13
ehn_ram_1p  256 x 837 (soc-cluster       214k   SF     fakeram_256x128 (1 x 7)         7
            snoop-filter bank, eight
            banks)
ehn_ram_2p  64 x 189                     12k    SF     fakeregfile_64x64 (1 x 3)       3
            (edge-pair snoop-filter
            register file)
ehn_ram_2p  128 x 512                    64k    --     fakeregfile_128x64 (1 x 8)      8
ehn_ram_1p  2048 x 39                    80k    --     fakeram7_2048x39                1
ehn_ram_1p  100 x 100                    10k    --     fakeram7_128x64 (1 x 2)         2
ehn_ram_1p  4096 x 64                    256k   --     fakeram_256x64 (16 x 1)         16
ehn_ram_2p  64 x 128                     8k     --     fakeregfile_64x64 (1 x 2)       2
ehn_ram_2p  32 x 200                     6k     --     fakeregfile_32x46 (1 x 5)       5
ehn_ram_2p  16 x 256 (edge-pair direct   4k     DTX,   fakeregfile_32x46 (1 x 6)       6
            transfer parks; I/O bridge          IOB
            write-line tiles 0 and 1,
            both configurations)
ehn_ram_2p  16 x 182 (edge-pair atomic   2.9k   AT     fakeregfile_32x46 (1 x 4)       4
            record RAM)
any         at most MAX_FLOP_BITS bits   --     --     flop array                      --
==========  ===========================  =====  =====  ==============================  =====

Tile layout (the hierarchy that a testbench reaches into). Let ``M_WORDS`` and ``M_BITS`` be the
chosen macro's words and bits, ``ROWS = ceil(DEPTH / M_WORDS)`` and ``COLS = ceil(WIDTH /
M_BITS)``. Under the wrapper instance ``<ram>``, the tile of row ``r`` (0 to ``ROWS-1``) and
column ``c`` (0 to ``COLS-1``) is the instance
``<ram>.g_macro.g_row[r].g_col[c].u_tile.g_<macro>.u_macro`` (``<macro>`` the macro's name, for
example ``g_fakeregfile_64x64``), and in simulation its words are the array
``...u_macro.u_model.mem_q[0:M_WORDS-1]``. That tile holds

- the words (rows of the caller's array) ``r * M_WORDS`` to ``r * M_WORDS + M_WORDS - 1``:
  word ``a`` of the array is at macro address ``a mod M_WORDS`` (``a[M_ADDR_W-1:0]``) of row
  ``r = a / M_WORDS`` (the high address bits); with ``ROWS`` = 1 and ``DEPTH`` below
  ``M_WORDS`` only macro words 0 to ``DEPTH-1`` are used;
- the bits ``c * M_BITS`` to ``c * M_BITS + M_BITS - 1`` of the word: macro bit ``k`` of tile
  column ``c`` is word bit ``c * M_BITS + k``; in the last column the bits at or above
  ``WIDTH`` are padding (written 0, never read).

An array kept as flops is ``<ram>.g_flops.mem_q[0:DEPTH-1]``, word ``a`` whole. Example: the
edge-pair snoop filter's row store ``u_sf.u_store.g_rf.u_rf.u_ram`` (``ehn_ram_2p``, 64 rows of
``ROW_W`` bits, 193 to 256) is one row of four ``fakeregfile_64x64`` tiles: set ``s`` is macro
word ``s`` of each ``g_row[0].g_col[c]`` tile, which holds row bits ``64c`` to ``64c + 63``.
The soc-cluster banks ``u_sf.u_store.g_bank.u_bank.g_bank[b].u_ram`` (``ehn_ram_1p``, 256 rows
of 837 bits) are one row of seven ``fakeram_256x128`` tiles per bank
(``g_row[0].g_col[c].u_tile.g_fakeram_256x128.u_macro``, bits ``128c`` to ``128c + 127``; bits
837 to 895 of column 6 are padding). Which bank and word hold a set is the snoop filter's
choice (its page, Storage); these rules give the tile and bits of that word.

A bank row wider than 768 bits does not land on ``fakeram7_256x256``: four of them (1,024
bits) take more footprint than thirteen ``fakeram_256x64`` (up to 832 bits) or seven
``fakeram_256x128`` (833 to 896 bits, the soc-cluster snoop filter's 837-bit row).

ehn_sync and ehn_rst_sync
-------------------------

Configuration: ``ehn_sync``: ``WIDTH``, ``RESET_VAL``. ``ehn_rst_sync``: none.

Ports: ``ehn_sync``: ``clk``, ``rst_n``, ``d_i``, ``q_o``. ``ehn_rst_sync``: ``clk``,
``rst_n_i``, ``rst_n_o``.

Pipelining and Latency: two flops. ``q_o`` follows a stable ``d_i`` after two to three edges;
each bit is synchronized on its own, so a multi-bit ``d_i`` must be Gray-coded, independent
levels, or held while a synchronized control bit announces it. ``rst_n_o`` falls with
``rst_n_i`` without a clock and rises on the second rising edge after ``rst_n_i`` rises.

Ordering and Stalls: none.

ehn_cdc_hs
----------

Configuration: ``WIDTH``.

Ports: source domain ``src_clk``, ``src_rst_n``, ``src_valid_i``, ``src_ready_o``,
``src_data_i``; destination domain ``dst_clk``, ``dst_rst_n``, ``dst_valid_o``,
``dst_ready_i``, ``dst_data_o``.

Pipelining and Latency: two-phase handshake. A source handshake loads a source payload
register and toggles a request bit; the request crosses through ``ehn_sync``; the destination
shows the payload register while request and acknowledge differ; the destination handshake
toggles the acknowledge, which crosses back through ``ehn_sync``. ``dst_valid_o`` rises two to
three ``dst_clk`` edges after the source handshake; ``src_ready_o`` returns two to three
``src_clk`` edges after the destination handshake. Only the two control bits are synchronized:
the payload register is loaded only while idle, so it is stable from before the request toggles
until the acknowledge has returned. The payload path needs a max-delay constraint of one
destination clock period in the SDC (not a false path).

Ordering and Stalls: one word per round trip, in order. Both resets are asserted together;
resetting one side alone can lose or repeat the word in flight (a crossing whose sides reset
apart uses ``ehn_cdc_rr``). No RTL instance uses this cell at present; its checkers and
proofs are kept.

ehn_cdc_rr
----------

A request/response crossing between two asynchronous clocks whose two sides may be reset
independently (the register block's APB crossing, ``doc/units/register_block.rst``, The
crossing, which gives the rules and the outcome of each reset alone).

Configuration: ``REQ_W``, ``RSP_W``.

Ports: requester domain ``src_clk``, ``src_rst_n``, ``src_req_valid_i``, ``src_req_ready_o``,
``src_req_data_i`` [REQ_W], ``src_rsp_valid_o``, ``src_rsp_ready_i``, ``src_rsp_data_o``
[RSP_W], ``src_rsp_abort_o`` (the crossing answered without the other side: the responder was
in reset; ``src_rsp_data_o`` is then zero); responder domain ``dst_clk``, ``dst_rst_n``,
``dst_req_valid_o``, ``dst_req_ready_i``, ``dst_req_data_o``, ``dst_rsp_valid_i``,
``dst_rsp_ready_o``, ``dst_rsp_data_i``. Each side resets only with its own reset.

Pipelining and Latency: four-phase handshake. ``src_req_ready_o`` takes a request into the
requester's word register and raises the request level (a register) in the next cycle;
``dst_req_valid_o`` rises two to three ``dst_clk`` edges later and stays until
``dst_req_ready_i``; the responder then offers its response (``dst_rsp_ready_o`` is high while
one is awaited), which goes into the responder's word register with the acknowledge level;
``src_rsp_valid_o`` rises three to four ``src_clk`` edges later (two to three synchronizer
edges and the decision edge) and stays until ``src_rsp_ready_i``. The request falls with the
decision and the acknowledge falls three to four ``dst_clk`` edges later (two to three
synchronizer edges and the edge that drops it); the next request waits until the requester
sees the acknowledge low. Beside the two levels, each through ``ehn_sync``: the requester's up
flag, phase and a toggle that changes in every ``src_clk`` edge; the responder's up flag, its
mirror of the requester's phase and its running flag (out of reset). Only these eight levels
are synchronized; each word register changes only while the other side does not read it, so
the word paths need a max-delay constraint of one destination clock period in the SDC (not a
false path). The requester decides an answer from one view of its synchronized copies: the
acknowledge high with the responder up is the response, taken whole (the response word is not
reset); the responder seen down is an abort. No mix of old and new copies gives a false answer,
so the answer is decided from ``src_clk`` flops only. The responder comes up after a reset only
once it has seen four changes of the toggle between real samples, the last made when every
requester-side copy held levels sampled after the reset; the requester comes up after a reset by
a phase handshake with the responder's mirror, which the responder writes only while it sees the
requester down with nothing in flight.

Ordering and Stalls: one word per round trip, in order. A request is taken by the responder
at most once. While the requester sees the responder down, a raised request is answered with
``src_rsp_abort_o``, and so is a new request at once, except while the requester sees the
responder running but not yet up: then a new request waits (``src_req_ready_o`` low) for at
most 12 ``src_clk`` cycles of seeing it so, and is answered with ``src_rsp_abort_o`` after
those. A request whose level is still in the responder's synchronizer when the
requester is reset may be taken (up to the third ``dst_clk`` edge after the reset's
assertion); it is completed once and its answer is never seen by the requester.

ehn_clk_gate
------------

Configuration: none. With ``EHN_ASAP7`` defined (synthesis) the cell instantiates the ASAP7
integrated clock gate ``ICGx1_ASAP7_75t_R`` (``CLK``, ``ENA``, ``SE``, ``GCLK``; a
latch_posedge_precontrol gate); without it a behavioural latch and AND model the gate.

Ports: ``clk_i``, ``en_i``, ``test_en_i`` (scan: keeps the clock running), ``clk_o``.

Pipelining and Latency: ``clk_o = clk_i & en_l``, where ``en_l`` holds ``en_i | test_en_i``
through a latch transparent while ``clk_i`` is low; ``en_i`` must settle before the rising edge
of ``clk_i``; no glitch on ``clk_o``.

Intended latch: the behavioural model's latch ``clk_gate_en_l`` in module ``ehn_clk_gate``
is the only latch of the design. The elaboration check (Yosys ``select -assert-none
t:$dlatch``) excludes exactly that cell; any other ``$dlatch`` is a fault.

Ordering and Stalls: none.

Bound checkers
--------------

One checker module per interface kind in ``dv/assertions/common/``, attached to every
instance of the cells by module type in ``ehn_common_bind.sv`` and listed in
``common_chk.f``:

==============  ============================================================================
Checker         Properties; where bound
==============  ============================================================================
ehn_hs_chk      valid held until ready; payload stable while stalled; valid not unknown out
                of reset. Both channels of ``ehn_fifo``, ``ehn_pipe_reg``, ``ehn_skid`` and
                ``ehn_cdc_hs`` (each side on its own clock); the responder's two channels
                and the requester's response channel of ``ehn_cdc_rr``. The input side
                checks the producer that drives the cell.
ehn_fifo_chk    no write accepted when full; no read offered when empty; count at most
                DEPTH; ready and valid agree with the count; the count moves by writes minus
                reads. ``ehn_fifo``.
ehn_arb_chk     grant one-hot or zero; only to a requester; some grant whenever a request
                is set; the index names the grant. ``ehn_rr_arb``, ``ehn_wrr_arb``.
ehn_onehot_chk  one-hot (or one-hot or zero). ``ehn_fifo`` pointers, ``ehn_wrr_arb`` turn
                holder (clocked); ``ehn_onehot_enc`` input (deferred immediate assertion,
                the cell has no clock).
==============  ============================================================================

Each property is written as Verilator concurrent SVA (no ``or``, ``within`` or ``[->N]``)
and, with ``FORMAL`` defined, as immediate assertions in a clocked block for Yosys/sby. Under
a formal proof the input-side channel properties describe the environment and are to be
taken as assumptions; no sby proof has been set up yet. The RAM wrappers' registered read
row is not checked (it exists only inside the macro branch of a generate).

What was run
------------

- Verilator 5.052 ``--lint-only -Wall`` and slang on every cell and model, with several
  parameter sets per cell (N from 1 to 128, FIFO depths 1 to 1024, SECDED 8 to 1024 data bits,
  RAM shapes above): no warning.
- Yosys 0.69 ``read_slang; hierarchy; proc; check -assert; select -assert-none t:$dlatch`` on
  every cell except ``ehn_clk_gate`` with the parameter sets above: passes. On
  ``ehn_clk_gate`` the only ``$dlatch`` is ``clk_gate_en_l``.
- SECDED: encoder and decoder together in Verilator for 8, 13, 64 and 1024 data bits: every
  single-bit error of the code word (data and check bits) corrected and flagged, every double
  error (all pairs at 8, 13 and 64 bits; one pair in seven at 1024) flagged uncorrectable.
- A random-traffic driver (not part of the repository) in Verilator with ``--assert``, with
  the checkers bound, against reference models written in the driver: FIFO, skid buffer and
  register stage in series, both arbiters, the priority and one-hot encoders, the CDC cell on
  two unrelated clocks, ``ehn_ram_1p`` 256 x 720 (macros) and 10 x 20 (flops), ``ehn_ram_2p``
  128 x 512 (macros): no mismatch, no assertion. Deliberate misuse (valid dropped while
  stalled, payload changed while stalled, a multi-hot encoder input, a forced FIFO count, a
  forced grant to a non-requester) fired the matching assertion in both the concurrent and
  the ``FORMAL`` forms.
- Not run: sby proofs, synthesis and timing of the cells in the ASAP7 flow, the
  ``EHN_ASAP7`` clock-gate branch in any tool except a Verilator port check against the
  platform's cell model.

Snoop filter (``ehn_sf``)
=========================

The snoop filter is the home's inclusive directory: for every line that a coherent client may
hold it keeps the directory state, the owner (or forwarder) and the sharer vector. It takes one
lookup per cycle from the tracker, returns a result to the protocol engine a fixed ``SF_LAT`` =
3 cycles later, and takes that result's update one cycle after the result. The set rows sit in
SRAM (a register file or one-port banks, by size) with two SECDED words per way (tag and
state); a read-modify-write bypass keeps back-to-back lookups of one set correct at full rate. Interfaces and the cycle
numbering of a request are in ``doc/architecture.rst``; directory states in
``doc/protocol.rst``.

RTL (``rtl/snoop_filter``, list in ``snoop_filter.f``):

========================  ==================================================================
Module                    Function
========================  ==================================================================
``ehn_sf``                ports, pipeline registers L1 to W, forwarding, update merge, scrubber
``ehn_sf_store``          row storage: RAM kind and bank count from the size, reset sweep
``ehn_sf_store_rf``       register-file storage (``ehn_ram_2p``), same-cycle write bypass
``ehn_sf_store_bank``     one-port banks (``ehn_ram_1p``), write buffer, shared drain select
``ehn_sf_row_dec``        SECDED decode of a row (all ways and the PLRU field in parallel)
``ehn_sf_row_enc``        SECDED encode of a row, poison marking of uncorrectable ways
``ehn_sf_match``          stage L2: tag compare, hit select, empty-way choice, victim
``ehn_sf_inj``            error injection: XOR mask on the row read of one lookup
``ehn_sf_iso``            isolation sweep: sweep control, search of an isolated owner's way
``ehn_dir_busy``          busy forms of the directory states (shared with the protocol engine)
``ehn_sf_plru_victim``    tree pseudo-LRU victim
``ehn_sf_plru_touch``     tree pseudo-LRU update for one way
========================  ==================================================================

Configuration
-------------

==========  ===========================================  ===============  ==============
Parameter   Meaning                                      soc-cluster      edge-pair
==========  ===========================================  ===============  ==============
N_CCP       coherent ports: sharer-vector width, 1-16    8                2
SF_SETS     sets, power of 2, 16-4096                    2048             64
SF_WAYS     ways, power of 2, 2-16                       16               4
PA_W        physical address width, 32-52                40               40
SIDE_W      sideband carried from lookup to result       24               21
==========  ===========================================  ===============  ==============

All are checked at elaboration (``$error`` in a generate block). Derived localparams:
``LINE_W = PA_W - 6``, ``SET_W = clog2(SF_SETS)``, ``TAG_W = LINE_W - SET_W``,
``WAY_W = clog2(SF_WAYS)``, ``SF_WB_DEPTH = 8`` (write-buffer entries of one-port banks).
The set index is ``line[SET_W-1:0]``, the tag ``line[LINE_W-1:SET_W]``. The RAM kind and
the bank count follow from ``SF_SETS`` (Storage, below).

Ports
-----

``ehn_sf`` has non-ANSI ports (widths from ``ehn_defs.vh``) and matches the ``u_sf``
instance of ``ehn_top``.

==================  =====  ==============  =================================================
Signal              Dir    Width           Meaning
==================  =====  ==============  =================================================
clk, rst_n          in     1, 1            core clock, active-low asynchronous reset
lk_valid_i          in     1               lookup request
lk_ready_o          out    1               lookup taken when high with lk_valid_i
lk_line_i           in     LINE_W          line address
lk_side_i           in     SIDE_W          sideband, returned unchanged on rs_side_o
lk_kill_i           in     1               cancels the lookup accepted in the previous cycle
rs_valid_o          out    1               result (3 cycles after acceptance), no ready
rs_side_o           out    SIDE_W          the lookup's sideband
rs_hit_o            out    1               a valid way holds the line
rs_way_o            out    WAY_W           hit way; on a miss the way to allocate
rs_alloc_ok_o       out    1               miss, and rs_way_o is an empty way
rs_state_o          out    DIR_ST_W        state of the hit way; DIR_I on a miss
rs_owner_o          out    CCP_PORT_W      owner (DIR_EM, DIR_O) or forwarder (DIR_F); 0 on
                                           a miss
rs_sharers_o        out    N_CCP           holders, owner included; 0 on a miss
rs_rec_o            out    1               the set has a recoverable way (tag word good,
                                           state word uncorrectable or corrupt code)
rs_rec_way_o        out    WAY_W           with rs_rec_o: the lowest recoverable way
rs_rec_live_o       out    1               its valid bit (tag word): it held a line
rs_rec_hit_o        out    1               its valid bit is set and its tag is the
                                           lookup's: the lookup's line is that way's
rs_rec_tag_o        out    TAG_W           its tag (its line is {tag, set})
rs_rec_state_o      out    1               its state word decoded to a code the mode
                                           lacks or that disagrees with the valid bit
                                           (DIR_STATE); 0: it did not decode (SF_UNCORR)
rs_fence_o          out    1               the set has a tag-lost way (set fence)
cfg_proto_i         in     PROTO_W         HN_MODE.PROTO: which state codes exist
flt_dir_tag_o       out    1               pulse: a lookup's read (with rs_valid_o) or a
                                           completed scrub or clear read found a tag-lost
                                           way (DIR_TAG)
flt_dir_set_o       out    SET_W           with flt_dir_tag_o: its set
flt_dir_way_o       out    WAY_W           with flt_dir_tag_o: the lowest tag-lost way
inj_way_i           in     WAY_W           level (HN_ERRINJ): the way whose word is flipped
inj_tag_i           in     1               level (HN_ERRINJ): 1 flips the way's tag word,
                                           0 its state word
clr_valid_i         in     1               pulse (software clear): empty way clr_way_i of
                                           set clr_set_i (Set fence and software clear)
clr_set_i           in     SET_W           with clr_valid_i
clr_way_i           in     WAY_W           with clr_valid_i
clr_busy_o          out    1               a clear is pending or in flight
sf_iso_busy_o       out    1               an isolation sweep runs (HN_ISO_SWEEP.BUSY)
sf_iso_left_o       out    SET_W+1         set visits the sweep still has to make
                                           (HN_ISO_SWEEP.SETS_LEFT)
rs_vic_ok_o         out    1               miss without an empty way: rs_way_o is an
                                           eligible victim (Back-invalidation victim)
rs_busy_any_o       out    1               some way of the set is busy (DIR_BS, DIR_BE,
                                           DIR_BO)
up_valid_i          in     1               update, one cycle after the result it answers
up_way_i            in     WAY_W           way to write: the result's rs_way_o
up_state_i          in     DIR_ST_W        new state; DIR_I empties the way
up_owner_i          in     CCP_PORT_W      new owner or forwarder
up_sharers_i        in     N_CCP           new holders
up_evict_i          in     1               mark way up_way_i busy: its state becomes the
                                           busy form of its current state, its tag, owner
                                           and sharers are kept; up_state_i, up_owner_i,
                                           up_sharers_i are ignored
up_recover_i        in     1               directory-error recovery: way up_way_i (the
                                           result's rs_rec_way_o) is written with
                                           up_state_i, up_owner_i, up_sharers_i under its
                                           own tag (the kept row's, from its good tag
                                           word), and its line is reported on ev_* unless
                                           up_state_i is DIR_I
ev_valid_o          out    1               pulse, the cycle after an up_evict_i or
                                           up_recover_i update
ev_line_o           out    LINE_W          the evicted or recovered line: the way's tag
                                           and the set
flt_corr_o          out    1               pulse: with rs_valid_o, the lookup's read had a
                                           corrected error; without it, a scrub corrected
                                           a row
flt_uncorr_o        out    1               pulse: with rs_valid_o, the lookup's read had an
                                           uncorrectable error; without it, a scrub found
                                           one
inj_sf_sgl_i        in     1               level (HN_ERRINJ SF_SGL): flip one bit of way
                                           inj_way_i's word (inj_tag_i) in the next
                                           accepted lookup's read
inj_sf_dbl_i        in     1               level (HN_ERRINJ SF_DBL): flip two bits; wins
                                           over inj_sf_sgl_i
sf_inj_done_o       out    1               pulse: the injection was applied; in the L2
                                           cycle of the lookup that took it
iso_i               in     N_CCP           level (HN_ISO): a rising bit starts an isolation
                                           sweep (Isolation sweep)
vic_room2_i         in     1               the tracker has at least two victim entries free
                                           (registered)
vic_claim_o         out    1               pulse: the sweep marked a victim way busy and
                                           claims a victim entry
==================  =====  ==============  =================================================

What the protocol engine must do (the bypass relies on it): ``up_way_i`` is the ``rs_way_o``
of the result it answers, and an update writes a way with a non-DIR_I state only when that
result was a hit or had ``rs_alloc_ok_o`` set; an update with ``up_evict_i`` only when that
result was a miss with ``rs_vic_ok_o`` set. The one exception is the directory-error
recovery: with ``rs_rec_o`` set the update may write way ``rs_rec_way_o`` instead (with
``up_recover_i``: under the way's own tag). Lookups one and two behind it read that way as it
was (not good, so it is neither offered to them nor their victim), and the protocol engine
makes such a lookup look up again when it sees ``rs_rec_o`` for that set (``doc/protocol.rst``,
Directory errors). An ``up_valid_i`` in a cycle that follows no result is ignored.

Pipelining and Latency
----------------------

Cycle numbers count from the lookup's acceptance (cycle 0), which is cycle 2 of a request in
the architecture's pipeline table; the result is at cycle 3 (request cycle 5), the update
and the protocol engine's action at cycle 4 (request cycle 6), and Fwd-GetS at request cycle
7, inside its budget of 8.

=====  =====  =================================================================================
Cycle  Stage  Work
=====  =====  =================================================================================
0      L0     lk_valid_i & lk_ready_o: read the set's row in its bank; line and sideband
              registered.
1      L1     RAM data (or the write buffer's row of the set), bank select, SECDED decode of
              every way and of the PLRU field; lk_kill_i drops the lookup; forwarding of the
              two newest updates (table below); decoded row registered.
2      L2     tag compare of every way, hit select, lowest empty way, PLRU victim; rs_* and
              the fault pulses registered; the row is kept for the update.
3      L3     rs_valid_o and the result are out; the kept row moves on.
4      U      up_valid_i: the update is merged into the kept row (way up_way_i replaced, PLRU
              touched, the way's poison mark cleared) and registered.
5      W      the merged row is encoded (every way and the PLRU field) and written to its bank,
              or to the write buffer when its bank is read in this cycle.
=====  =====  =================================================================================

Timing at 500 MHz, ASAP7 slow corner (by construction; no synthesis or timing run has been
made of this unit yet):

- L1: macro clock-to-output, a 9-input AND-OR (eight banks and the write buffer, select
  registered), the injection XOR (mask from registers), the SECDED decode of each way's two
  words (the tag word is the wider, 24 or 29 data bits: syndrome tree about 5 levels, column
  compare 3, correcting XOR 1) and a 3-input forwarding multiplexer whose selects come from
  registers and ``up_valid_i``. The 32 (soc-cluster) decoders run in parallel.
- L2: tag XOR and a 23-input AND, in parallel the way classes (a 3-bit compare of the state
  against the mode's missing codes, the valid bit and the two lost marks: about 4 levels,
  shallower than the tag compare), then a 16-input AND-OR of the hit fields and the result
  multiplexer (about 12 levels, one more than before for the class AND). The
  empty-way priority encoder, the PLRU walk (6 multiplexer levels), the exclusion masks
  (same-set compares registered one stage earlier) and the recoverable way's first-one and
  AND-OR select of its tag run in parallel. ``cfg_proto_i`` is a register.
- The update's merge (U) and its re-encode (W) are off the lookup path: the merged row
  reaches the lookup stages only through 2- or 3-input multiplexers in front of registers.

Ordering and Stalls
-------------------

- Results come out in lookup order, exactly 3 cycles after acceptance; killed lookups
  leave a bubble. There is no back-pressure after L0.
- ``lk_ready_o`` is low only during the reset sweep and, with one-port banks, while all
  ``SF_WB_DEPTH`` (8) write-buffer entries are in use (a register file has no write buffer).
  It is a function of registers only and never depends on ``lk_valid_i``. In a cycle with
  ``lk_ready_o`` low no bank is read (no lookup, no scrub), so the buffer drains. The
  scrubber never lowers ``lk_ready_o``. The one other case is a taken slot (Isolation sweep,
  Set fence and software clear): while the isolation sweep runs or a software clear is
  pending, ``lk_ready_o`` is low in at most one cycle of every ``SF_SLOT_PERIOD`` (8), and
  that cycle's read is the sweep's or the clear's; the low cycle is decided one cycle ahead
  from registers.
- An update always completes. A register file writes it in its cycle. With one-port banks it
  is written directly when its bank is not read, otherwise buffered; one buffered row per
  cycle drains into a bank that is neither read nor written directly.
- Rates (one-port banks; a register file takes a lookup every cycle whatever the sets):
  random lookups with updates run at one lookup per cycle (only a write whose bank is
  read in the same cycle is buffered, 1 in 8 on average). Back-to-back lookups of one set run
  at one per cycle: its buffered writes replace each other in one entry. Lookups of
  different sets in one bank run at one per cycle for a burst that the buffer absorbs (about
  eight writes; with four entries a run of six lookups in one bank among seven, which random
  traffic produces, stalled the input once in 12,000 cycles); sustained, one bank does one
  read and one write per lookup with updates, so such a stream settles at about one lookup
  every two cycles (the one-port limit).

Entry and row layout
--------------------

A way is stored as two SECDED code words (``ehn_secded_enc``/``ehn_secded_dec``, check-bit
count from ``ehn_secded_ecc_w``, code word ``{check, data}``), so that what the recovery needs
(which line the way holds) has its own check apart from the directory state:

- state word, data low bits first ``{sharers, owner, state}`` (``META_W = N_CCP + CCP_PORT_W +
  DIR_ST_W`` bits);
- tag word, data ``{tag, valid}`` with ``valid`` lowest (``TAG_W + 1`` bits); ``valid`` is 1
  exactly when the way's state is not DIR_I (every write sets it so).

The PLRU node bits of the set (``SF_WAYS - 1``, zero-extended to the SECDED minimum of 8 data
bits) have a code word of their own. Row, low bits first: way 0 state word, way 0 tag word,
way 1 state word, ..., PLRU code word. Inside the pipeline a decoded way is ``{valid, tag,
state, owner, sharers}`` (``ENT_W = META_W + TAG_W + 1``), sharers lowest, with two marks per
way: state word lost and tag word lost.

================================  ========================  ========================
Field                             soc-cluster               edge-pair
================================  ========================  ========================
state word data / check / code    15 / 6 / 21               9 / 5 / 14
tag word data / check / code      24 / 6 / 30               29 / 7 / 36
way (both code words)             51                        50
PLRU node bits / padded           15 / 15                   3 / 8
PLRU check bits / code word       6 / 21                    5 / 13
way w in the row                  [51w+50 : 51w]            [50w+49 : 50w]
... its state word / tag word     [51w+20:51w] / +21..+50   [50w+13:50w] / +14..+49
PLRU code word in the row         [836:816]                 [212:200]
row width                         837                       213
================================  ========================  ========================

Classes of a decoded way (``doc/protocol.rst``, Directory errors): good (both words decode,
the valid bit agrees with the state, the code exists in ``cfg_proto_i``'s mode); recoverable
(the tag word decodes; the state word does not, or its code is one the mode lacks or disagrees
with the valid bit); tag-lost (the tag word does not decode). Codes the mode lacks: DIR_O (3)
outside MOESI, DIR_F (4) outside MESIF, 7 in MESI. Only a good way hits, is empty for
allocation or is a victim.

Storage
-------

``ehn_sf_store`` chooses the RAM kind and the bank count from ``SF_SETS`` at elaboration.
Both kinds return at L1 the newest row of the set read at L0, a write of that set in the
read's cycle included, and take every write in its cycle.

Register file, ``SF_SETS`` <= 256 (``ehn_sf_store_rf``)
   One ``ehn_ram_2p`` (one read and one write port) of ``SF_SETS`` rows: a read and a write
   in every cycle, no banks, no write buffer, so ``lk_ready_o`` is low only during the reset
   sweep. The RAM's read data is undefined when the row read is written in the same cycle
   (the d = 5 case of the bypass table): the store then registers the written row and
   returns it in place of the RAM's.

One-port banks, ``SF_SETS`` > 256 (``ehn_sf_store_bank``)
   ``SF_BANKS = SF_SETS/256`` banks, at least 4 and at most 8 (and at most the store's
   parameter ``BANKS``, which ``ehn_sf`` sets to 8), each an ``ehn_ram_1p`` of
   ``SF_SETS/SF_BANKS`` rows; the bank is ``line[BANK_W-1:0]`` (``BANK_W = clog2(SF_BANKS)``)
   and the row within the bank ``line[SET_W-1:BANK_W]``. A write whose bank is read in the
   same cycle goes to the write buffer (``SF_WB_DEPTH`` = 8 rows, below). The buffer drains
   one row per cycle through one shared select: the lowest-numbered entry whose bank is
   neither read nor written directly. Because the read set arrives late (from the lookup
   input), two candidates are chosen from registers: A, the lowest valid entry whose bank the
   update does not write, and B, the lowest such entry of another bank; the read then picks
   A unless A's bank is read, else B. Each bank takes its write data from the update's row
   or from that one drained row (one 2-input multiplexer per bank), and its address from an
   AND-OR of the read, write, drain and sweep addresses.

Why these limits. The register-file macros of the platform are at most 128 words deep; up to
two depth tiles, a register file costs no write buffer and no bank multiplexers, and beyond
that the 256-word one-port macros take less area per bit. One-port banks need at least four:
with a read and a write in most cycles, a buffered row must find a third bank free to drain
into. More than eight banks would add write-data multiplexers of a full row each for little
gain (random traffic buffers one write in ``SF_BANKS``).

Macros of the shipped configurations (the RAM wrappers choose the macro kind of least
footprint, doc/units/common.rst):

- edge-pair: register file of 64 rows x 213 bits. ``ehn_ram_2p`` tiles it from 4
  ``fakeregfile_64x64`` side by side (256 bits, the top 43 unused; 3 with the former 189-bit
  row). Fewer are not possible: a row is read whole in one cycle and the widest register-file
  macro has 64 bits.
- soc-cluster: 8 one-port banks x 256 rows x 837 bits. ``ehn_ram_1p`` tiles each bank from
  4 ``fakeram7_256x256`` side by side (1,024 bits, the top 187 unused): 32 macros (24 with the
  former 741-bit row, before the tag word had its own check).

Cost (the rows below were measured with the former 741- and 189-bit rows; the wider row has
not been synthesized), measured with ``make synth``'s scripts (``NUM_CORES=2 nice bash syn/run_synth.sh
CONFIG``; its hierarchical count keeps ``u_sf`` and ``u_sf.u_store`` as modules), in cells
including the macros; doc/synthesis.rst has the runs, the whole tables and the timing:

======================================  ============  ===========  ===========================
Configuration and RTL                   Filter cells  Store cells  Macros
======================================  ============  ===========  ===========================
edge-pair, ``ab3fdb3``                  7,850         1,520        3 ``fakeregfile_64x64``
edge-pair, ``947b56e`` (before)         86,793        80,463       none (8 flop-array banks)
soc-cluster, ``8bf2c55``, ``ehn_sf``    76,067        50,625       24 ``fakeram7_256x256``
======================================  ============  ===========  ===========================

The soc-cluster row is ``ehn_sf`` synthesized alone as the top at soc-cluster parameters;
the whole soc-cluster block has not been synthesized with this storage yet (doc/synthesis.rst
says why).

One lookup reads one bank; one update writes one row of one bank. A row write writes the
whole row (no write mask): the update's row is the kept, decoded row of its lookup with the
changed way, re-encoded whole.

Read-modify-write bypass
------------------------

Every write is a whole row made from the kept row of its lookup, and every kept row is
brought up to date with every earlier update of its set, so the newest write of a set is the
whole set. Forwarding therefore replaces the consumer's row by the producer's row; it never
merges single ways. "Merged row" below is the update being merged in stage U in this cycle
(``up_valid_i`` high); "W row" is the merged row registered in stage W.

Producer P: a lookup whose update arrives at P's cycle 4. Consumer C: a later live lookup of
the same set, accepted d cycles after P. Two lookups of one line are never both live (the
tracker kills the later one), so C's line differs from P's.

====  ==================  =====================================================================
d     C's stage at P's    Mechanism
      update
====  ==================  =====================================================================
1     L3 (its result is   Result: at C's L2, P was in L3; the way of P's result (hit, offered
      out)                empty way or victim) is neither offered to C nor C's victim.
                          Kept row: the merged row replaces C's row on its way from L3 to U.
2     L2                  Result: at C's L2, P is in U; P's way is neither offered to C nor
                          C's victim.
                          Kept row: the merged row replaces C's row on its way from L2 to L3.
3     L1                  The merged row replaces the decoded row on its way into L2, before
                          the tag compare: C's result and kept row are complete.
4     L0 (read)           At C's L1 the W row replaces the decoded row into L2.
5     before L0           P's W row meets C's read of the same bank and is buffered; at C's
                          L1 the store returns the buffered row instead of the RAM row. A
                          register file writes it and returns the registered written row.
>=6   before L0           P's row is in the bank (written before C's read) or in the write
                          buffer (returned at C's L1 as for d = 5).
====  ==================  =====================================================================

Priority where several apply at L1: merged row, then W row, then write buffer, then RAM (the
newer first). Only d = 1 and d = 2 leave C's result computed from a row without P's update.
That is correct for the hit and its fields, because P writes only its own way: its hit way
(another line), or its offered empty way, which C is not offered. What C may see out of date
in those two cases, all on the safe side: a way P empties is still seen as full, P's PLRU touch
is missing from C's victim choice, and a recoverable way that P overwrites still sets
``rs_rec_o``. The same-set compares for d = 1, 2 and the L2 and L3 forwarding selects are
registered one stage ahead (``sf_same1_*``, ``sf_same2_*``).

Write buffer (``ehn_sf_store``): at most one entry per set. A buffered write of a set that is
already buffered replaces that entry; a direct write of a buffered set empties the entry (it
is older). Such an entry shares the write's bank and so never drains in that cycle. The
lowest free entry takes a new set; one is always free when a write is buffered, because the
write is buffered only when its bank is read, and no read is issued while the buffer is full.

Reset sweep
-----------

Reset makes the directory empty without relying on RAM contents: from the release of reset
``ehn_sf_store`` writes every row, one row of every bank per cycle (all banks in parallel),
with the encoded empty row (every way ``{tag 0, DIR_I, owner 0, sharers 0}`` with its check
bits, PLRU field 0 with its check bits; built by an ``ehn_sf_row_enc`` on constant inputs).
The sweep takes ``SF_SETS/SF_BANKS`` cycles for one-port banks and ``SF_SETS`` for a register
file: 256 in soc-cluster, 64 in edge-pair; ``lk_ready_o`` is low during the sweep and rises
in the next cycle.

ECC handling
------------

- Both words of every way and the PLRU field are decoded at L1. A single-bit error is
  corrected in the decoded row; the result uses the corrected values.
- ``flt_corr_o`` / ``flt_uncorr_o``: one pulse, with ``rs_valid_o``, per lookup (not killed)
  whose read (RAM or write-buffer row) had a corrected / an uncorrectable error in any word.
  They report what the read found, also when a forwarded row replaced it. The scrubber's
  reports come only in cycles without a result (Background scrubber).
- Correctable errors are written back with the next update of that set (the update writes
  the whole row, re-encoded from the corrected decoded row) or by the background scrubber
  (below), whichever comes first. A lookup without an update writes nothing.
- Uncorrectable errors: the word is marked lost in the pipeline row (a state-word mark and a
  tag-word mark per way). When a row is written, a word still marked lost is written back
  with two code bits inverted, so it reads back uncorrectable again instead of becoming
  good-looking data; writing the way (an update of that way, a recovery, a software clear)
  clears both marks. A PLRU field with an uncorrectable error is used as read (any value is a
  legal PLRU state) and written back clean with the next update; it sets ``flt_uncorr_o`` but
  makes no way recoverable or tag-lost.
- Stage L2 classifies every way (Entry and row layout) with ``cfg_proto_i``: ``rs_rec_o`` and
  the fields of the lowest recoverable way (``rs_rec_way_o``, ``rs_rec_live_o``, its valid bit;
  ``rs_rec_tag_o``; ``rs_rec_hit_o``, valid and tag equal to the lookup's; ``rs_rec_state_o``,
  decoded but a corrupt code), and ``rs_fence_o`` for a tag-lost way. The protocol engine acts
  on them (``doc/protocol.rst``, Directory errors). ``flt_dir_tag_o`` pulses with the result of
  a lookup whose read has a tag-lost way, with ``flt_dir_set_o`` and ``flt_dir_way_o`` (the
  lowest such way); for a completed scrub or clear read that finds one, in the first cycle
  without a result, as the scrub's other reports.

PLRU
----

Tree pseudo-LRU over the set's ways, ``SF_WAYS - 1`` node bits in heap order (node n has
children 2n+1 and 2n+2; bit 0 points at the lower half of the node's ways, 1 at the upper
half), stored in the row with their own SECDED code word. The victim is the leaf the bits
lead to from the root. Only updates touch the tree: every node on the path to ``up_way_i`` is
set to point away from it (also when the update empties the way). Lookups without an update
do not touch it. The empty-way choice is the lowest empty way and does not use the tree.

Background scrubber
-------------------

The scrubber reads every set in turn in the lookup slots that no lookup takes, and writes a
row with a correctable error back corrected; an uncorrectable error is reported and left.

- Slot: in a cycle with ``lk_ready_o`` high and ``lk_valid_i`` low, L0 reads the set of the
  scrub counter (``SET_W`` bits, reset to 0, plus one for every scrub read, wrapping from
  ``SF_SETS - 1`` to 0). The bank read enable is ``lk_ready_o``; ``lk_valid_i`` selects the
  read address (the lookup's set or the counter), so a lookup always has the slot and is never
  delayed. No scrub is issued during the reset sweep or while the write buffer is full
  (``lk_ready_o`` low); the first scrub read is in the first cycle with ``lk_ready_o`` high and
  no lookup.
- Pipeline: the scrub goes through L1 (RAM or write-buffer row, SECDED decode of every way and
  the PLRU field, as for a lookup), L2, L3 and U in the lookup stage registers, marked as a
  scrub: it gives no ``rs_valid_o``, touches no PLRU bit and takes no update (the slot has no
  result, so ``up_valid_i`` cannot apply to it). At U its decoded row, unchanged, goes to W
  when the read had a corrected error in any way or in the PLRU field and the scrub is not
  abandoned. W re-encodes the whole row and writes it like an update's row: directly into a
  free bank, otherwise into the write buffer. An uncorrectable way is written back still
  uncorrectable (two code bits inverted, as for an update); a row whose errors are all
  uncorrectable is not written.
- Abandonment (read-modify-write rules). The scrub's row must not be older than an update of
  its set, and its write must not overtake one. It is abandoned, writing and reporting
  nothing, when (a) at its L1 a live lookup of its set is in L2, L3 or U (its update may be
  missing from the row read), or W writes a row of its set; or (b) a lookup of its set is
  accepted in cycles 1 to 4 after the scrub read (seen in L1 while the scrub is in L2, L3 or
  U, and in L0 while it is in U; a lookup killed later counts too). An update written in the
  cycle of the scrub read or earlier is in the row read (the bank, or the write-buffer row
  that the store returns instead). An abandoned set is scrubbed again on the next pass. With
  (a) and (b) no update of the set is written between the scrub's read and its write, and no
  lookup reads the set in that time, so the forwarding table needs no scrub case.
- Reporting: a completed scrub (not abandoned) that corrected an error pulses ``flt_corr_o``
  once, and one that found an uncorrectable error pulses ``flt_uncorr_o`` (on every pass
  while the error stays). A cycle with ``rs_valid_o`` high carries that result's report only,
  so a scrub's pulse goes out in the first cycle without a result from the scrub's W cycle
  (cycle 5 after its read) on; until then it waits in a one-bit register per kind, where a
  second scrub report of the same kind merges with it (one pulse for both).
- Period: at zero load a full pass over the sets takes ``SF_SETS`` cycles: 2,048 in
  soc-cluster, 64 in edge-pair. Under load the pass stretches by the cycles that lookups
  take; at one lookup per cycle no scrub runs. An error flipped in an idle directory is thus
  corrected and reported within ``SF_SETS + 5`` cycles.
- Bank use: a scrub read uses its bank like a lookup read, so an update written in the same
  cycle to that bank goes to the write buffer, and buffered rows of that bank wait a cycle.
  A scrub write happens only for a row with a correctable error.
- Timing: the scrub adds a 2-input multiplexer on the bank read address (select
  ``lk_valid_i``), an ``SET_W``-bit increment on the counter, and 2-input multiplexers in front
  of the W registers; the per-way correction flags are those the decoder already produces.
  The abandonment compares are the forwarding compares and feed only scrub registers and the
  W valid bit; nothing is added to L1 or L2 of a lookup.

Back-invalidation victim
------------------------

The flow is in ``doc/protocol.rst`` (Back-invalidation); the filter's part:

- Stage L2, in parallel with the hit compare: a way is eligible when its state is DIR_S,
  DIR_EM, DIR_O or DIR_F (valid, not busy), it is good (Entry and row layout), it is not the ``rs_way`` of a
  same-set lookup one or two ahead (in L3 or U, hit or miss: its update is not in this row),
  and its tag differs from the tag of every same-set lookup one or two behind (in L1, and the
  lookup accepted in L0 in this cycle). The victim is the PLRU leaf when eligible, else the
  lowest eligible way; ``rs_vic_ok_o`` = miss, no empty way, some eligible way. On such a miss
  ``rs_way_o`` is the victim (else, as before, the PLRU leaf).
- The empty-way choice excludes the ``rs_way`` of a same-set lookup one or two ahead, hit or
  miss (it used to exclude only an offered empty way).
- Stage U, ``up_evict_i``: the kept row's way ``up_way_i`` gets state DIR_BS (from DIR_S),
  DIR_BE (from DIR_EM) or code 7 (DIR_BO from DIR_O, DIR_BF from DIR_F: one code, as DIR_O
  and DIR_F never exist in the same directory mode, so the filter needs no mode), tag, owner
  (the forwarder of DIR_F included) and sharers unchanged; the
  PLRU is touched as for any update. The kept row is current (the victim is never a way with
  an update in flight), so the busy way holds the holders as they are. ``ev_valid_o`` and
  ``ev_line_o`` (the way's tag and the set) are registered in the same cycle and are out in
  the W cycle.
- A busy way hits, is not empty and is never a victim. It is emptied by the EVICT lookup's
  update (rows EV1 to EV3) like any way written DIR_I.
- Timing: the behind-tag compares are ``SF_WAYS`` x ``TAG_W`` XORs against a register (L1) and
  against ``lk_line_i`` (L0, a 2:1 multiplexer of tracker registers) with a ``TAG_W``-input
  AND, beside the hit compare; the eligible mask enters a ``SF_WAYS``-input priority encoder
  and a 2:1 multiplexer after the PLRU walk (about 4 levels more than the PLRU path, which
  was not the longest). The busy-form and tag select of ``up_evict_i`` are in U, off the
  lookup path.

Error injection
---------------

HN_ERRINJ.SEL = SF_SGL / SF_DBL (``doc/units/safety.rst``, Error injection) reaches the filter
as the levels ``inj_sf_sgl_i`` / ``inj_sf_dbl_i``, with the way ``inj_way_i`` and the word
``inj_tag_i`` (1: the tag word, 0: the state word; both 0 when the register block has no such
fields). ``ehn_sf_inj`` applies it behind the RAM read, in front of the L1 decoder:

- The first lookup accepted (L0) while a level is high takes the injection. At its L1 the row
  read (RAM, write buffer or the register file's bypass row) has data bit 0 of the chosen word
  of way ``inj_way_i`` inverted, and for SF_DBL also data bit 1 (state word: sharers bits 0
  and 1 at N_CCP >= 2; tag word: the valid bit and tag bit 0). The mask is an AND-OR of the
  registered way one-hot with two per-word bit patterns. Scrub reads never take an injection.
- ``sf_inj_done_o`` pulses in that lookup's L2 cycle. No later lookup takes the injection until
  both levels have been low for a cycle (the safety manager clears SEL in the cycle after the
  pulse), so it is applied once. A lookup killed in L1 gives it back (no pulse); the next
  accepted lookup takes it.
- What follows is what a real error of that word does (nothing is special-cased): SF_SGL is
  corrected (``flt_corr_o`` with the result) and rewritten clean by the set's next write.
  SF_DBL sets ``flt_uncorr_o`` with the result and makes the way recoverable (state word) or
  tag-lost (tag word); the protocol engine recovers the way or fences the set (``doc/protocol.
  rst``, Directory errors). The stored row is not flipped, but the lookup's own update, if it
  writes the row, writes the lost word back uncorrectable (ECC handling), as it would a real
  error; a recovery rewrites the way clean. So SF_DBL on a state word exercises the whole
  recovery (a way that held a line is recalled from every MESI-class port), and SF_DBL on a
  tag word raises DIR_TAG, fatal at reset (the self-test masks it, ``doc/units/safety.rst``).
- Timing: one XOR per row bit behind the RAM read (the mask from registers: a one-hot way and
  two patterns), in front of the decoder; the take and the done pulse are registers of the
  lookup valid and kill.

Isolation sweep
---------------

Port isolation (``doc/units/safety.rst``, Port isolation) asks that the lines an isolated
client owned be poisoned in memory, and its release (Leaving isolation) that no way names the
reset client, which holds nothing. The filter's part (``ehn_sf_iso``):

- Input ``iso_i`` [N_CCP] (HN_ISO, ``sm_iso``). A bit that rises (seen the cycle after) starts
  a sweep of ``SF_SETS`` set visits from the set the sweep counter holds (so every set is
  visited once after the last rise; a rise during a sweep restarts the count). While a sweep
  runs it owns the scrub slots and the scrubber pauses (its counter holds): no scrub read of
  another set may write back a row that the sweep is about to mark or rewrite.
- One sweep read is in flight at a time: in a scrub slot with no sweep read in L1 to U, L0
  reads the sweep's set. The read travels as a scrub (same decode, correction write-back,
  reports and abandonment rules, Background scrubber). At its U, unless abandoned, the kept row
  is searched for the lowest way that is DIR_EM or DIR_O (valid, not busy), good, and
  whose owner field names a port with its ``iso_i`` bit set (a way to mark), and for the
  lowest other good way in a stable state (DIR_S, DIR_EM, DIR_O, DIR_F) whose sharer vector
  holds an isolated port or, in DIR_F, whose forwarder is one (a way to rewrite).
- With a way to mark and ``vic_room2_i`` (at least two victim entries free, registered in the
  tracker), the way gets the busy form of its state (DIR_BE or DIR_BO; tag, owner, sharers and
  PLRU kept) in the row written at W, its line is reported on ``ev_*`` in the W cycle like an
  ``up_evict_i`` victim, and ``vic_claim_o`` pulses in the U cycle: the tracker counts the
  claimed victim entry in that cycle. Room 2 rather than 1: the engine may claim one entry for
  the result of the cycle in which the sweep claims (it does not see the sweep's claim), while
  the result slot one cycle ahead of the sweep's U was the sweep's own, so no action claims in
  the sweep's U cycle.
- Else, with a way to rewrite, the way is written at W without the isolated ports: their
  sharer bits cleared; a DIR_F way whose forwarder is isolated becomes DIR_S with no owner (as
  PS4 leaves it: the line is clean and memory current, so nothing is recalled or written); a
  way left with no sharer is empty (as PS5). No victim entry, snoop or report.
- The set is then read again (the next read, at least five cycles later, sees the written row
  through the store's write bypass), until a read finds no way to mark or rewrite: then the
  sweep moves to the next set. An abandoned read, or one that found only a way to mark and no
  room, reads the same set again.
- The EVICT that follows meets EV2 or EV3: its recall goes to the isolated owner, which the
  snoop unit does not send; the entry's snoop timeout completes it at once (``tmo_snp_now``,
  doc/units/safety.rst, Port isolation), so the line is treated as lost; the other holders get
  Inv as for any victim. Whether memory then holds the line poisoned is direct transfer's part
  of the snoop timeout (doc/units/safety.rst, Known weaknesses), not the filter's.
- So when the sweep is over, no way it found names an isolated port: the ways it marked busy are
  emptied by their EVICT, the others have been rewritten.
- Slots under load. The sweep uses every scrub slot (a cycle with no lookup), and besides
  takes a share of the lookup slots: while it runs and has no read in flight, ``lk_ready_o``
  is low in one cycle of every ``SF_SLOT_PERIOD`` = 8 (a register decided one cycle ahead: the
  sweep wants a read and at least 8 cycles have passed since the last taken slot), and that
  cycle's read is the sweep's. So the sweep takes at most 1/8 of the lookup slots, and none
  when idle slots serve it.
- Bound. A set visit needs one read (one more for each way it marks or rewrites, and a repeat
  when a read is abandoned or finds no victim room). At full load (a lookup offered every
  cycle) the taken slots come every 8 cycles and a read's U is 4 cycles after it, so the next
  read is at most 8 cycles after the previous one: at most ``8 x SF_SETS`` cycles for a sweep,
  512 in edge-pair and 16,384 in soc-cluster, plus 8 per marked or rewritten way and per
  repeated read (abandonment needs a lookup of the same set within the read's four cycles; no
  victim room lasts until a victim entry frees, which the bound does not cover). At zero load a
  visit takes 5 cycles (320 and 10,240 cycles).
- Status: ``sf_iso_busy_o`` is high while the sweep runs, ``sf_iso_left_o`` the visits left
  (``SF_SETS`` after a rise, 0 when done); both registers, for HN_ISO_SWEEP.
- Timing (by construction, not measured): the search at U is a port decode and compare per way
  and an 8-input sharer test, two 16-input first-ones, the merge's AND-OR of the written way's
  entry and the rewrite (a sharer mask, its zero test and a 2-input multiplexer) in front of
  the W register, off the lookup path; the L0 read address gains one 2-input multiplexer
  (sweep or scrub set). ``vic_room2_i`` (a tracker register) reaches ``vic_claim_o`` through
  one AND gate.

Set fence and software clear
----------------------------

A way whose tag word does not decode is tag-lost: the home does not know which line it held,
so the protocol engine answers every lookup of the set that hits no good way with RSPH_ERR
(``doc/protocol.rst``, Directory errors) and the filter raises DIR_TAG (``flt_dir_tag_o``, set
and way). The fence is the stored state itself: a write of the row writes the tag word back
still uncorrectable, and neither lookups nor the scrubber ever rewrite it. Its way back to the
reset value without a reset of the block is the software clear:

- Software reads the DIR_TAG record (set and way), decides what to do with the lines of that
  set (the holders of the lost line are unknown to the home, which is why DIR_TAG is fatal at
  reset), and writes the clear request: ``clr_valid_i`` with ``clr_set_i`` and ``clr_way_i``
  (the register block's HN_SF_CLR: SET, WAY; the write starts it and BUSY reads
  ``clr_busy_o``). A request while one is pending is ignored; software polls BUSY.
- The filter keeps the request (``clr_busy_o`` high) and reads the set as a scrub read in the
  next scrub slot, or in a taken slot (``lk_ready_o`` low one cycle in ``SF_SLOT_PERIOD``, as
  for the isolation sweep; the sweep's read goes first when both wait), with the scrub's
  abandonment rules. At its U, unless abandoned (then the set is read again), way
  ``clr_way_i`` is written empty (valid 0, tag 0, DIR_I, clean code words, both marks
  cleared) in the row written at W, and ``clr_busy_o`` falls in the next cycle. Any way may be
  cleared (a recoverable one too: it is then written empty without a recall, the software's
  decision). Under full load a clear read is issued within 8 cycles (after the sweep read in
  flight, if any) and writes 5 cycles later.
- The clear read reports as a scrub: a tag-lost way it reads sets ``flt_dir_tag_o`` (the way
  being cleared included, as it was read).
Verification status
-------------------

Run: Verilator 5.052 ``--lint-only -Wall`` and slang with both configurations' parameters
(clean, with UNUSEDPARAM off for the constants of the shared include files); ``make
lint-edge-pair lint-soc-cluster elab-edge-pair`` (Verilator, slang, Yosys ``read_slang`` with
``check -assert`` and no latch cells); Verible format check. The unit testbench
(``dv/tests/unit/snoop_filter``) in both parameter sets: every test passes; its bench models the
scrubber from this page (scrub slots, abandonment, repair, reports) and checks the fault outputs
against that model in every cycle, so ``tb_sf_ecc_single`` and ``tb_sf_ecc_double`` accept a
scrub report only when the model has one due. ``tb_sf_scrub`` checks the scrubber (single and
double errors at zero load against the period, and random traffic). Abandonment is reached only
by chance (mainly a lookup of the flipped set right after a scrub read); no test targets each
abandonment case on purpose. No synthesis or timing run has been made.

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

Directory-error recovery, error injection and busy states (this revision)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Run: the unit testbench in both parameter sets (``build/venv/bin/python -m pytest -q
dv/tests/unit/snoop_filter``): 24 passed; it drives ``up_recover_i``, ``inj_sf_sgl_i`` and
``inj_sf_dbl_i`` at 0 and has no test of them. The top-level runs are those listed in
``doc/units/protocol_engine.rst`` (Verification): the recovery is exercised by the edge-pair
dir_error tests through a test-only force on the RAM model. Error injection has no test yet
(none at the unit or top level); its behaviour above is by construction only.

Isolation sweep (this revision)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Run: lint-edge-pair, elab-edge-pair, lint-soc-cluster, elab-soc-cluster and lint-format: pass.
Unit bench (both parameter sets, the bench driving ``iso_i`` and ``vic_room2_i`` at 0): 24
passed. Edge-pair top-level tests race_evict_mesi, race_evict_moesi, race_evict_mesif,
many_lines_mesi, many_lines_moesi, many_lines_mesif, set_pressure, dir_error_mesi,
dir_error_moesi, dir_error_mesif, reg_map and reg_driver: pass. safety_isolation fails on its
listed outstanding-read check (reads of the isolated port outstanding at the HN_ISO write get
no answer: not the filter's); its check that the line the port held dirty reaches memory
poisoned and that no snoop reaches the isolated port passed in that run. sf_lookup_rate_top
fails as listed (0.378). No test targets the sweep itself (a set visited after the rise, a
DIR_O way, a sweep read abandoned, no victim room); not run: soc-cluster, timing.

Two-word ways, way classes, taken slots, clear and injection into a way (this revision)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Run: Verilator ``-Wall`` of ``ehn_sf`` alone at both configurations' parameters, ``make lint``
targets lint-edge-pair and lint-soc-cluster, ``make elab`` for both configurations: pass.
Edge-pair top-level tests on this RTL (``dv/run.py --config edge-pair``): read_miss,
write_back, rc_getv_putv, fault_sf_corr, fault_sf_uncorr, many_lines_mesi, many_lines_moesi,
many_lines_mesif, race_evict_mesi, race_evict_moesi, race_evict_mesif, set_pressure,
random_mix, share_mesi, share_moesi, share_mesif, safety_isolation, atomic_alu,
atomic_held_mesi, atomic_poison, iob_merge and reg_driver_selftest pass; dir_error_mesi,
dir_error_moesi, dir_error_mesif and fault_dir_state fail because their test-only force looks
for the way in the former single-code-word layout (README, Known issues); fault_iso_auto and
sf_lookup_rate_top fail as listed before. The checkers ``ehn_sf_own_chk`` (taken-slot period,
one own read in flight, marks and clears only in an own read's U) and ``ehn_sf_match_chk`` (at
most one good way hits) were bound in those runs and fired nothing. A scratch run (not
committed) of dir_error_mesi and dir_error_moesi with the force moved to the new layout (two
bits of the state word) showed the recovery on the way's own line: the owner's PutM answered
RSPH_ERR, the recall's dirty line written to memory, the fault event with the set and the way.
Not run: the unit bench (its model is of the former layout and ports), soc-cluster
simulation, any test of the fence, the software clear, the taken slots or the DIR_TAG
event (no test reaches a tag-lost way yet), synthesis and timing of the wider row.

// ehn_regmap.rdl: the Ermine-HN register map in SystemRDL 2.0, the one source of the map.
// From it rtl/regs/gen_regmap.py writes the C header sw/ehn_regs.h, the IP-XACT description
// doc/regs/ehn_regmap.xml and the register tables doc/regs/ehn_regmap_tables.rst; the
// testbench reads its register model from this file. The register block (rtl/regs) and
// rtl/include/ehn_regmap.vh are hand-written and checked against it by the tests.
// Registers are 32 bits at byte offsets in a 4 KiB APB4 window. An access to an offset not
// listed, a write to a read-only register, or a write that the register's description refuses
// completes with PSLVERR = 1 and changes nothing.

enum ehn_proto_e {
  MESI  = 2'd0 { desc = "MESI directory"; };
  MOESI = 2'd1 { desc = "MOESI directory"; };
  MESIF = 2'd2 { desc = "MESIF directory"; };
};

enum ehn_class_e {
  MESI = 1'd0 { desc = "MESI-class client: states follow HN_MODE.PROTO"; };
  RC   = 1'd1 { desc = "release-consistency client: V and I only, not tracked"; };
};

enum ehn_flt_class_e {
  CORR   = 2'd0 { desc = "correctable: corrected, nothing lost"; };
  UNCORR = 2'd1 { desc = "uncorrectable: a request failed or a line was lost"; };
  FATAL  = 2'd2 { desc = "fatal: the home may be inconsistent"; };
};

enum ehn_flt_src_e {
  CCP_PARITY  = 4'd0 { desc = "parity error on a coherent-port channel"; };
  CCP_ILLEGAL = 4'd1 { desc = "illegal opcode, ID or message for the port's state"; };
  SF_CORR     = 4'd2 { desc = "snoop-filter single-bit error, corrected"; };
  SF_UNCORR   = 4'd3 { desc = "snoop-filter double-bit error"; };
  REQ_TMO     = 4'd4 { desc = "transaction exceeded HN_TMO_REQ"; };
  SNP_TMO     = 4'd5 { desc = "snoop answer exceeded HN_TMO_SNP"; };
  MEM_TMO     = 4'd6 { desc = "memory response exceeded HN_TMO_MEM"; };
  MEM_RESP    = 4'd7 { desc = "SLVERR or DECERR on a memory port"; };
  IOP_PROTO   = 4'd8 { desc = "I/O-port request the bridge cannot serve"; };
  DIR_STATE   = 4'd9 { desc = "illegal directory state read"; };
  CCP_TMO     = 4'd10 { desc = "coherent-port ingress head, write-data slot or credit held
                          past its bound"; };
  DIR_TAG     = 4'd11 { desc = "snoop-filter way whose tag is lost; its set is fenced"; };
};

enum ehn_errinj_sel_e {
  NONE      = 4'd0 { desc = "no injection"; };
  SF_SGL    = 4'd1 { desc = "single-bit error in word WORD of way WAY on the next snoop-filter
                            lookup's read"; };
  SF_DBL    = 4'd2 { desc = "double-bit error in word WORD of way WAY on the next snoop-filter
                            lookup's read"; };
  CCP_PAR   = 4'd3 { desc = "parity error on the next message of link LINK received on coherent
                            port PORT"; };
  TMO       = 4'd4 { desc = "the next timer check of a waiting entry of kind KIND fires (entry
                            ENTRY when ENTRY_SEL is 1)"; };
  MEM_RESP  = 4'd8 { desc = "SLVERR on the next R beat received on memory port PORT"; };
  IOP_PROTO = 4'd9 { desc = "the next read or write request on I/O port PORT taken as an
                            exclusive access"; };
  DIR_STATE = 4'd10 { desc = "the next snoop-filter hit in a state with an owner checked with
                            an owner that holds no copy"; };
};

enum ehn_errinj_kind_e {
  REQ = 2'd0 { desc = "request timer"; };
  SNP = 2'd1 { desc = "snoop timer"; };
  MEM = 2'd2 { desc = "memory timer"; };
};

enum ehn_errinj_word_e {
  STATE   = 2'd0 { desc = "the state bits of the way's state word"; };
  SHARERS = 2'd1 { desc = "the sharer bits of the way's state word"; };
  TAG     = 2'd2 { desc = "the way's tag word"; };
};

enum ehn_errinj_link_e {
  REQ = 2'd0 { desc = "REQ: the next request"; };
  RSP = 2'd1 { desc = "RSP: the next response of any kind"; };
  DAT = 2'd2 { desc = "DAT: the next data beat"; };
  SNP = 2'd3 { desc = "RSP: the next answer to a snoop"; };
};

addrmap ehn_regmap {
  name = "Ermine-HN registers";
  desc = "APB4 register block of the Ermine-HN coherent home node.";
  default regwidth = 32;
  default accesswidth = 32;

  // Fault-source vector shared by HN_FLT_EN, HN_FLT_STATUS and HN_FLT_FATAL: bit n is
  // source n of ehn_flt_src_e; bits n >= 12 read 0 and ignore writes.
  reg {
    name = "Identification";
    field { sw = r; hw = na; desc = "\"EH\" and the register-map revision 2.0"; }
      VALUE[31:0] = 32'h4548_0200;
  } HN_ID @ 0x000;

  reg {
    name = "Build configuration 0";
    desc = "Values of the ehn_top parameters the block was built with.";
    field { sw = r; hw = w; desc = "N_CCP, coherent ports"; } N_CCP[4:0];
    field { sw = r; hw = w; desc = "N_IOP, I/O ports"; } N_IOP[11:8];
    field { sw = r; hw = w; desc = "N_MEM, memory ports"; } N_MEM[18:16];
    field { sw = r; hw = w; desc = "log2(TRK_DEPTH)"; } TRK_LOG2[27:24];
  } HN_CFG_INFO0 @ 0x004;

  reg {
    name = "Build configuration 1";
    field { sw = r; hw = w; desc = "log2(SF_SETS)"; } SETS_LOG2[3:0];
    field { sw = r; hw = w; desc = "SF_WAYS"; } WAYS[12:8];
    field { sw = r; hw = w; desc = "IOP_DATA_W / 8"; } IOP_BYTES[23:16];
    field { sw = r; hw = w; desc = "PA_W"; } PA_W[29:24];
  } HN_CFG_INFO1 @ 0x008;

  reg {
    name = "Control";
    field { sw = rw; hw = r; desc = "1: the ingress admits requests"; } EN[0:0] = 1'b0;
    field { sw = rw; hw = r; desc = "1: an enabled fatal fault that names coherent port n sets
            HN_ISO bit n"; } ISO_AUTO[1:1] = 1'b0;
  } HN_CTRL @ 0x010;

  reg {
    name = "Directory mode";
    desc = "Written only while HN_CTRL.EN is 0 and HN_STATUS.IDLE is 1; a write at another
            time, or of PROTO 3, completes with PSLVERR and changes nothing.";
    field { sw = rw; hw = r; encode = ehn_proto_e; desc = "directory protocol"; }
      PROTO[1:0] = 2'd0;
  } HN_MODE @ 0x014;

  reg {
    name = "Status";
    desc = "Occupancy of the units. A unit whose own occupancy output is not built reports the
            tracker's (doc/registers.rst, Built registers).";
    field { sw = r; hw = w; desc = "TRK_IDLE to ATOM_IDLE all 1 and SWEEP_BUSY 0"; } IDLE[0:0];
    field { sw = r; hw = w; desc = "no tracker entry in use"; } TRK_IDLE[1:1];
    field { sw = r; hw = w; desc = "no ingress head, write-data slot, credit or retry state held";
          } ING_IDLE[2:2];
    field { sw = r; hw = w; desc = "no snoop queued or awaited"; } SNP_IDLE[3:3];
    field { sw = r; hw = w; desc = "no line held by direct transfer"; } DTX_IDLE[4:4];
    field { sw = r; hw = w; desc = "no memory access or write-back buffer entry outstanding"; }
      MEM_IDLE[5:5];
    field { sw = r; hw = w; desc = "no I/O burst outstanding"; } IOB_IDLE[6:6];
    field { sw = r; hw = w; desc = "no atomic operation in the atomic unit"; } ATOM_IDLE[7:7];
    field { sw = r; hw = w; desc = "the snoop filter's isolation sweep is running"; }
      SWEEP_BUSY[8:8];
  } HN_STATUS @ 0x018;

  reg {
    name = "Credit status";
    field { sw = r; hw = w; desc = "bit n: coherent port n holds outstanding credits or retried
            requests; bits n >= N_CCP read 0"; } PORTS[15:0];
  } HN_CRD_STATUS @ 0x01C;

  reg {
    name = "Snoop timeout";
    field { sw = rw; hw = r; desc = "core cycles from a snoop's issue to its answer; 0 off"; }
      CYCLES[31:0] = 32'd4096;
  } HN_TMO_SNP @ 0x020;

  reg {
    name = "Request timeout";
    field { sw = rw; hw = r; desc = "core cycles from allocation to completion; 0 off"; }
      CYCLES[31:0] = 32'd65536;
  } HN_TMO_REQ @ 0x024;

  reg {
    name = "Memory timeout";
    field { sw = rw; hw = r; desc = "core cycles from AR or AW to the last R beat or B; 0 off"; }
      CYCLES[31:0] = 32'd4096;
  } HN_TMO_MEM @ 0x028;

  reg {
    name = "Ingress time base";
    desc = "Period of the ingress's time base (doc/units/ingress.rst, Recovery): a request
            waiting for its write data, a write-data line waiting for its request and a credit
            not used are retired or reclaimed after 2 to 3 periods.";
    field { sw = rw; hw = r; desc = "core cycles per tick; 0 stops the ingress's bounds"; }
      PERIOD[15:0] = 16'd1024;
  } HN_TMO_ING @ 0x02C;

  reg {
    name = "Fault enables";
    field { sw = rw; hw = r; desc = "bit n enables fault source n (ehn_flt_src_e)"; }
      SRC[15:0] = 16'h0000;
  } HN_FLT_EN @ 0x030;

  reg {
    name = "Fault status";
    field { sw = rw; onwrite = woclr; hw = w; hwset; desc = "bit n: source n reported an enabled
            fault; write 1 to clear (also clears the source's HN_FLT_CNT count)"; }
      SRC[15:0] = 16'h0000;
  } HN_FLT_STATUS @ 0x034;

  reg {
    name = "Fatal fault sources";
    field { sw = rw; hw = r; desc = "bit n: source n drives fault_n while its status is set"; }
      SRC[15:0] = 16'h0A08;
  } HN_FLT_FATAL @ 0x038;

  reg {
    name = "First fault log 0";
    desc = "The first enabled fault since VALID was last cleared (by a write of 1 to
            HN_FLT_OVF.CLR_LOG or a reset).";
    field { sw = r; hw = w; encode = ehn_flt_class_e; desc = "fault class"; } CLASS[1:0] = 2'd0;
    field { sw = r; hw = w; encode = ehn_flt_src_e; desc = "fault source"; } SRC[7:4] = 4'd0;
    field { sw = r; hw = w; desc = "requester: bit 4 clear for coherent port [3:0], set for
            I/O port [2:0]"; } PORT[12:8] = 5'd0;
    field { sw = r; hw = w; desc = "tracker entry"; } TRK[22:16] = 7'd0;
    field { sw = r; hw = w; desc = "snoop-filter way (directory sources)"; } WAY[27:24] = 4'd0;
    field { sw = r; hw = w; desc = "1: ADDR names only the snoop-filter set (its index in the
            line-address bits), the line is not known"; } ASET[30:30] = 1'b0;
    field { sw = r; hw = w; desc = "the log holds a fault"; } VALID[31:31] = 1'b0;
  } HN_FLT_LOG0 @ 0x040;

  reg {
    name = "First fault log 1";
    field { sw = r; hw = w; desc = "fault address [31:0]"; } ADDR_LO[31:0] = 32'd0;
  } HN_FLT_LOG1 @ 0x044;

  reg {
    name = "First fault log 2";
    field { sw = r; hw = w; desc = "fault address [PA_W-1:32]"; } ADDR_HI[19:0] = 20'd0;
  } HN_FLT_LOG2 @ 0x048;

  reg {
    name = "Fault log overflow";
    field { sw = rw; onwrite = woclr; hw = w; hwset; desc = "an enabled fault was not logged;
            write 1 to clear"; } OVF[0:0] = 1'b0;
    field { sw = w; hw = r; singlepulse; desc = "write 1: clear HN_FLT_LOG0.VALID so that the
            next fault is logged"; } CLR_LOG[1:1] = 1'b0;
    field { sw = rw; onwrite = woclr; hw = w; hwset; desc = "bit 16 + k: an enabled fault of
            source k was not logged; write 1 to clear"; } LOST[31:16] = 16'h0000;
  } HN_FLT_OVF @ 0x04C;

  reg {
    name = "Error injection";
    desc = "One-shot: SEL returns to NONE in the cycle after the injection is applied. A
            write of a SEL value not listed, or of CCP_PAR with PORT >= N_CCP, completes with
            PSLVERR and changes nothing. The way, word, link and entry come from HN_ERRINJ1,
            read when the injection is applied. A selection that names a memory port, I/O
            port, way or entry the build lacks, or a reserved KIND, WORD or LINK, is never
            applied: SEL stays until software writes NONE.";
    field { sw = rw; hw = rw; encode = ehn_errinj_sel_e; desc = "what to inject"; }
      SEL[3:0] = 4'd0;
    field { sw = rw; hw = r; desc = "coherent port for CCP_PAR, memory port for MEM_RESP, I/O
            port for IOP_PROTO"; } PORT[11:8] = 4'd0;
    field { sw = rw; hw = r; encode = ehn_errinj_kind_e; desc = "timer kind for TMO (3
            reserved)"; } KIND[17:16] = 2'd0;
  } HN_ERRINJ @ 0x050;

  reg {
    name = "Error injection selection";
    desc = "Where the next injection of HN_ERRINJ is applied; write it before HN_ERRINJ.
            Every value is taken and reads back as written.";
    field { sw = rw; hw = r; desc = "snoop-filter way for SF_SGL and SF_DBL"; } WAY[3:0] = 4'd0;
    field { sw = rw; hw = r; encode = ehn_errinj_word_e; desc = "word of the way for SF_SGL and
            SF_DBL (3 reserved)"; } WORD[5:4] = 2'd0;
    field { sw = rw; hw = r; encode = ehn_errinj_link_e; desc = "link for CCP_PAR"; }
      LINK[9:8] = 2'd0;
    field { sw = rw; hw = r; desc = "tracker entry for TMO when ENTRY_SEL is 1"; }
      ENTRY[22:16] = 7'd0;
    field { sw = rw; hw = r; desc = "1: TMO fires on entry ENTRY only; 0: on the lowest waiting
            entry"; } ENTRY_SEL[23:23] = 1'b0;
  } HN_ERRINJ1 @ 0x054;

  reg {
    name = "Snoop-filter way clear";
    desc = "Software clear of one way of the snoop filter (doc/units/snoop_filter.rst, Set
            fence and software clear): a write starts it, way WAY of set SET is written empty
            at the filter's next scrub slot. A write with SET >= SF_SETS or WAY >= SF_WAYS
            completes with PSLVERR and changes nothing; a write while BUSY is 1 is ignored.";
    field { sw = w; hw = r; desc = "the set of the way to clear"; } SET[15:0] = 16'd0;
    field { sw = w; hw = r; desc = "the way to clear"; } WAY[20:16] = 5'd0;
    field { sw = r; hw = w; desc = "a clear is pending or in flight"; } BUSY[31:31];
  } HN_SF_CLR @ 0x058;

  reg {
    name = "Port isolation";
    desc = "Bit n set: coherent port n is isolated (its requests answered with an error, its
            snoops completed by the home). Set by software, or by a fatal fault of the port
            while HN_CTRL.ISO_AUTO is 1; released only by a write of 1 to HN_ISO_CLR, after
            the port's reset.";
    field { sw = rw; onwrite = woset; hw = rw; desc = "isolated coherent ports; write 1 to
            isolate, 0 changes nothing; bits n >= N_CCP read 0 and ignore writes"; }
      PORTS[15:0] = 16'h0000;
  } HN_ISO @ 0x060;

  reg {
    name = "Port isolation release";
    desc = "Write 1 to release the isolation of coherent port n (HN_ISO bit n). While the
            isolation sweep runs (HN_ISO_SWEEP.BUSY) a write completes with PSLVERR and
            changes nothing. An automatic isolation in the cycle of the release wins.";
    field { sw = w; hw = r; desc = "write 1: release port n (a one-cycle pulse); reads 0"; }
      PORTS[15:0] = 16'h0000;
  } HN_ISO_CLR @ 0x064;

  reg {
    name = "Isolation sweep status";
    field { sw = r; hw = w; desc = "the snoop filter's isolation sweep is running"; } BUSY[0:0];
    field { sw = r; hw = w; desc = "snoop-filter sets the sweep has still to visit"; }
      SETS_LEFT[28:16];
  } HN_ISO_SWEEP @ 0x068;

  reg {
    name = "Port soft reset";
    desc = "Write 1 to clear coherent port n's ingress state (doc/units/ingress.rst, Recovery,
            port clear): its queued requests are answered with an error, its write-data lines
            dropped, its credits and retried requests given back; its REQ link is not ready
            until that is done. Only the ingress is cleared: the port's requests in the
            tracker and its lines in the directory stay. A client that has itself been reset
            is recovered by isolation and release (HN_ISO, HN_ISO_CLR), which clears the
            ingress too. Bits n >= N_CCP are ignored.";
    field { sw = w; hw = r; desc = "write 1: soft reset of port n (a one-cycle pulse); reads 0"; }
      PORTS[15:0] = 16'h0000;
  } HN_PORTRST @ 0x06C;

  reg {
    name = "Fault counts";
    desc = "HN_FLT_CNTn holds the counts of sources 4n to 4n + 3, one byte each (source 4n in
            bits [7:0]). A count is the number of enabled fault events of its source since its
            HN_FLT_STATUS bit was last cleared, one per port, memory port, I/O port or entry
            named in a cycle; it stops at 255. Sources n >= 12 read 0.";
    field { sw = r; hw = w; desc = "count of source 4n"; } SRC0[7:0] = 8'd0;
    field { sw = r; hw = w; desc = "count of source 4n + 1"; } SRC1[15:8] = 8'd0;
    field { sw = r; hw = w; desc = "count of source 4n + 2"; } SRC2[23:16] = 8'd0;
    field { sw = r; hw = w; desc = "count of source 4n + 3"; } SRC3[31:24] = 8'd0;
  } HN_FLT_CNT[4] @ 0x070 += 4;

  reg {
    name = "Port configuration";
    desc = "One per coherent port n < N_CCP at 0x100 + 4n; other offsets answer PSLVERR.
            CLASS is written only while HN_CTRL.EN is 0 and HN_STATUS.IDLE is 1 (PSLVERR
            otherwise). CLASS resets to bit n of the CCP_RC_MASK parameter.";
    field { sw = rw; hw = r; encode = ehn_class_e; desc = "client class"; } CLASS[0:0] = 1'b0;
    field { sw = rw; hw = r; desc = "arbitration weight; 0 behaves as 1"; } WEIGHT[7:4] = 4'd1;
  } HN_PORTCFG[16] @ 0x100 += 4;
};

/* ehn_protocol.pml: hand-written part of the SPIN model of the Ermine-HN directory protocol.
 *
 * gen_promela.py puts the rule table in front of this text (match_row, load_action, the
 * encodings and the bound) and writes one model per directory mode. This part holds:
 * - the clients, from doc/protocol.rst (client states, "Client behaviour on snoops") and
 *   doc/coherent_port.rst (ordering rules 1 to 9): MESI-class clients with their transient
 *   states (a request outstanding beside the state the client may still use, as in the
 *   directory protocol chapter of A Primer on Memory Consistency and Cache Coherence) and
 *   release-consistency clients (V and I, GetV, PutV, ATOMIC);
 * - the home: one transaction per line at a time, later requests wait in the request network
 *   (doc/architecture.rst, Ordering and serialization); the table's first matching row and its
 *   actions; with EVICT rows in the table, back-invalidation of a victim line when a miss
 *   finds its set of NWAYS ways full (doc/protocol.rst, Back-invalidation);
 * - the networks: the snoop network to each client is a FIFO (ordering rule 1); requests,
 *   home-to-client responses and data, and client-to-home answers are unordered (one slot per
 *   client, line and kind; a client has one request per line outstanding, rule 6);
 * - the checks: single writer or multiple readers and the data value after every step;
 *   at every final state no request unanswered, no message in flight, the last write held by
 *   memory or a client, and the directory agreeing with the clients.
 * Data is one bit per copy: 1 for a copy holding the last write. A write clears every other
 *   copy (memory, clients, messages in flight). Each MESI-class client issues at most BUDGET
 *   requests and each RC client BUDGET_RC, so every run ends and a stuck request shows in its
 *   final state.
 */

#define MSG_NONE 255
#define NOROW 255
#define NOOWN 255
#define NS_KEEP 255
#define NCL (NCLI * NLINES)
#define IX(c, l) ((c) * NLINES + (l))
#define BIT(c) (1 << (c))
#define IS_RC(c) ((c) >= NMESI)
#define HAS_OWNER(s) ((s) == DIR_EM || (s) == DIR_O || (s) == DIR_F)
#define NOLINE 255
#define NOCLI NCLI

/* Client states (doc/protocol.rst, Client states). */
#define CS_I 0
#define CS_S 1
#define CS_E 2
#define CS_M 3
#define CS_O 4
#define CS_F 5
#define CS_V 6
#define READABLE(s) ((s) >= CS_S && (s) <= CS_F)
#define IS_PUT(m) ((m) == MSG_PUTS || (m) == MSG_PUTE || (m) == MSG_PUTM || (m) == MSG_PUTO)
#define IS_GET(m) ((m) == MSG_GETS || (m) == MSG_GETM || (m) == MSG_GETV || (m) == MSG_ATOMIC)

/* Action fields (doc/protocol.rst, Rule table). */
#define OWN_KEEP 0
#define OWN_REQ 1
#define OWN_NONE 2
#define SH_KEEP 0
#define SH_ADD 1
#define SH_DEL 2
#define SH_ONLY 3
#define SH_CLR 4
#define DSRC_NONE 0
#define DSRC_MEM 1
#define DSRC_OWNER 2
#define FWD_NONE 255
#define INV_NONE 0
#define INV_OTHERS 1
#define INV_ALL 2
#define RSP_NONE 0
#define RSP_DATA 1
#define RSP_GRANT 2
#define RSP_PUT_ACK 3
#define RSP_COMP 4

/* Snoop answers, client to home. */
#define ANS_NONE 0
#define ANS_CLEAN 1
#define ANS_DIRTY 2

/* Directory (snoop filter) and memory, per line. Every line maps to one set of NWAYS ways:
 * a line not in DIR_I holds a way. A busy way (a back-invalidation victim, DIR_BS, DIR_BE,
 * DIR_BO or, where the table has it, DIR_BF) keeps the state it was made from in d_st, its
 * owner or forwarder in d_own, and d_busy set; its EVICT requests wait in ev_pend (victim
 * entries in the line's chain). */
byte d_st[NLINES];
byte d_own[NLINES];
byte d_sh[NLINES];
bit d_busy[NLINES];
byte ev_pend[NLINES];
bit mem[NLINES];

/* Home transaction per line (the tracker entry that holds the line). */
bit t_busy[NLINES];
byte t_req[NLINES];
byte t_msg[NLINES];
byte t_row[NLINES];
byte t_acks[NLINES];
byte t_invset[NLINES];
bit t_fwd[NLINES];
byte t_fwdto[NLINES];
bit t_fgot[NLINES];
bit t_fval[NLINES];
bit t_fdirty[NLINES];
byte t_ackcnt[NLINES];
bit t_pval[NLINES];
bit t_relay[NLINES];
bit t_perf[NLINES];
bit t_cack[NLINES];

/* Request network (unordered): one slot per client and line; w_set marks a request that found
 * its set full and waits for a way-free event of the set. */
byte rq_msg[NCL];
bit rq_val[NCL];
bit rq_ill[NCL];   /* a request no client of its class may send in this mode (ILLEGAL) */
bit w_set[NCL];

/* Home to client, unordered: the response (DATA, GRANT, PUT_ACK, COMP) and relayed Inv-Acks. */
byte rs_kind[NCL];
byte rs_gr[NCL];
byte rs_n[NCL];
bit rs_v[NCL];
byte rs_ia[NCL];

/* Client to home, unordered: INV_ACK, forwarded data, COMP_ACK. */
bit ch_ia[NCL];
byte ch_snp[NCL];
bit ch_sv[NCL];
bit ch_ca[NCL];

/* Snoop network, home to client: ordered (Inv before any later forward). */
chan snp[NCLI] = [NLINES] of { byte, byte };

/* Clients, per client and line: state, request outstanding, data, and the answer collected. */
byte c_st[NCL];
byte c_req[NCL];
bit c_val[NCL];
bit c_dat[NCL];
byte c_gr[NCL];
byte c_need[NCL];
byte c_got[NCL];
bit c_dv[NCL];
byte budget[NCLI];
/* Requests that no client of the sender's class may send in this directory mode, left to
 * send in the run (ILLEGAL: 0 or 1, gen_promela.py --illegal); any client may send one from
 * any state: a MESI-class PutO where the mode has no O, or a MESI-class request from a
 * release-consistency client. The home must meet it with an illegal row and refuse it. */
byte ill_left = ILLEGAL;

/* Temporaries, used only inside one atomic step (not part of the state). */
hidden byte row;
hidden byte a_err, a_ns, a_own, a_sh, a_dsrc, a_fwd, a_inv, a_rsp, a_grant;
hidden byte a_wr, a_drop, a_wb, a_cmp;
hidden byte hi, hmsg, hpv, hcls, hst, hbase, hh, hw, hx, hk, hinv, hfwd, hn, hv, hc2, hi2;
hidden byte hocc;
hidden byte ck, cl, ci, cw, cr, hc, hl;
hidden byte sop, sl, si, rk, rg, rn, rv;

#define FAIL(text) printf(text); assert(false)

/* The rule table (match_row, load_action, row_name) is inserted here by gen_promela.py. */
/* @RULES@ */

/* A write: every copy other than the writer's stops holding the last write. */
inline write_line(l) {
  mem[l] = 0;
  t_fval[l] = 0;
  t_pval[l] = 0;
  for (hk : 0 .. NCLI - 1) {
    hi2 = IX(hk, l);
    c_val[hi2] = 0;
    rq_val[hi2] = 0;
    rs_v[hi2] = 0;
    ch_sv[hi2] = 0;
    c_dv[hi2] = 0
  }
}

/* Single writer or multiple readers, and every readable copy holds the last write. A line
 * with a Put outstanding has been replaced: it keeps its data only to answer snoops and is
 * neither read nor written (MI_A, SI_A, II_A of the Primer). */
inline check_inv() {
  for (cl : 0 .. NLINES - 1) {
    cw = 0;
    cr = 0;
    for (ck : 0 .. NMESI - 1) {
      ci = IX(ck, cl);
      if
      :: READABLE(c_st[ci]) && !IS_PUT(c_req[ci]) ->
         cr++;
         if
         :: c_val[ci] == 0 ->
            printf("DATA-VALUE: client %d line %d state %d reads a stale copy\n", ck, cl,
                   c_st[ci]);
            assert(false)
         :: else -> skip
         fi
      :: else -> skip
      fi;
      if
      :: (c_st[ci] == CS_E || c_st[ci] == CS_M) && c_req[ci] == MSG_NONE -> cw++
      :: else -> skip
      fi
    };
    if
    :: cw > 1 || (cw == 1 && cr > 1) ->
       printf("SWMR: line %d has %d writers and %d readers\n", cl, cw, cr);
       assert(false)
    :: else -> skip
    fi
  };
  /* the set never holds more lines than it has ways */
  if
  :: OCCUPIED > NWAYS ->
     printf("DIRECTORY: %d lines hold ways of a set of %d\n", OCCUPIED, NWAYS);
     assert(false)
  :: else -> skip
  fi
}

inline send_snp(k, op, l) {
  if
  :: len(snp[k]) >= NLINES ->
     printf("BOUND: snoop buffer of client %d full (%d entries)\n", k, NLINES);
     assert(false)
  :: else -> skip
  fi;
  snp[k]!op, l
}

inline send_rsp(c, l, kind, g, n, v) {
  hi2 = IX(c, l);
  if
  :: rs_kind[hi2] != RSP_NONE ->
     printf("UNANSWERED/DOUBLE: second response to client %d line %d\n", c, l);
     assert(false)
  :: else -> skip
  fi;
  rs_kind[hi2] = kind;
  rs_gr[hi2] = g;
  rs_n[hi2] = n;
  rs_v[hi2] = v
}

/* ---------------------------------------------------------------------------------------- */
/* Home                                                                                      */
/* ---------------------------------------------------------------------------------------- */

/* Work that waits for the snoop answers, then the end of the transaction (ordering rule 7). */
inline try_finish(l) {
  load_action(t_row[l]);
  hc2 = t_req[l];
  if
  :: t_busy[l] && !t_perf[l] && t_acks[l] == 0 && !t_fwd[l] ->
     if
     :: t_fgot[l] && t_fdirty[l] && a_wb -> mem[l] = t_fval[l]
     :: else -> skip
     fi;
     if
     :: t_msg[l] == MSG_ATOMIC ->
        /* The atomic reads the line, writes its result and returns the old line. */
        if
        :: a_dsrc == DSRC_OWNER -> hv = t_fval[l]
        :: a_dsrc == DSRC_MEM -> hv = mem[l]
        :: else -> FAIL("ACTION: ATOMIC row without a data source\n")
        fi;
        if
        :: hv == 0 ->
           printf("DATA-VALUE: ATOMIC of client %d line %d reads a stale line\n", hc2, l);
           assert(false)
        :: else -> skip
        fi;
        write_line(l);
        mem[l] = 1;
        if
        :: a_rsp == RSP_DATA -> send_rsp(hc2, l, RSP_DATA, a_grant, 0, 0)
        :: else -> FAIL("ACTION: ATOMIC row without DATA\n")
        fi
     :: t_msg[l] == MSG_PUTV ->
        /* The release is performed here: the PutV's bytes are the last write. */
        write_line(l);
        if
        :: a_wr -> mem[l] = 1
        :: else -> skip
        fi
     :: else ->
        if
        :: a_wr && (t_msg[l] == MSG_PUTM || t_msg[l] == MSG_PUTO) -> mem[l] = t_pval[l]
        :: a_wr && !(t_msg[l] == MSG_PUTM || t_msg[l] == MSG_PUTO) ->
           FAIL("ACTION: wr for a request without data\n")
        :: else -> skip
        fi
     fi;
     if
     :: a_rsp == RSP_PUT_ACK || a_rsp == RSP_COMP -> send_rsp(hc2, l, a_rsp, 0, 0, 0)
     :: else -> skip
     fi;
     t_perf[l] = 1
  :: else -> skip
  fi;
  if
  :: t_busy[l] && t_perf[l] && (a_cmp == 0 || t_cack[l]) ->
     /* A victim entry frees: requests that waited for one look up again. */
     if
     :: t_msg[l] == MSG_EVICT ->
        for (hk : 0 .. NCL - 1) {
          w_set[hk] = 0
        }
     :: else -> skip
     fi;
     t_busy[l] = 0;
     t_req[l] = 0;
     t_msg[l] = 0;
     t_row[l] = 0;
     t_invset[l] = 0;
     t_fwdto[l] = 0;
     t_fgot[l] = 0;
     t_fval[l] = 0;
     t_fdirty[l] = 0;
     t_ackcnt[l] = 0;
     t_pval[l] = 0;
     t_relay[l] = 0;
     t_perf[l] = 0;
     t_cack[l] = 0
  :: else -> skip
  fi
}

/* The row found by match_row: one must match, and a legal request never meets an illegal
 * row (illegal rows answer with an error: a request the clients may send is refused). */
inline row_checks(c, m) {
  if
  :: row == NOROW ->
     printf("TABLE: no row for client %d message %d state %d H%d W%d X%d\n", c, m, hst, hh, hw, hx);
     assert(false)
  :: else -> skip
  fi;
  load_action(row);
  if
  :: a_err ->
     printf("TABLE: legal request answered by an illegal row: client %d message %d state %d H%d W%d X%d, ", c, m, hst, hh, hw, hx);
     row_name(row);
     assert(false)
  :: else -> skip
  fi
}

/* The actions of the row in a_*, for requester c (NOCLI for an EVICT) of line l. */
inline apply_row(c, l, m, pv) {
  t_busy[l] = 1;
  t_req[l] = c;
  t_msg[l] = m;
  t_row[l] = row;
  t_pval[l] = pv;
  /* Forward to the owner named by the directory before the update. */
  hfwd = 0;
  if
  :: a_fwd != FWD_NONE ->
     if
     :: !HAS_OWNER(hbase) || d_own[l] >= NCLI || d_own[l] == c ->
        printf("ACTION: forward with no owner or to the requester: client %d state %d, ", c, hst);
        row_name(row);
        assert(false)
     :: else -> skip
     fi;
     hk = d_own[l];
     send_snp(hk, a_fwd, l);
     t_fwd[l] = 1;
     t_fwdto[l] = hk;
     hfwd = BIT(hk)
  :: else -> skip
  fi;
  /* Inv to holders other than the requester (and than the forwarded owner), or to all. */
  if
  :: a_inv == INV_OTHERS -> hinv = d_sh[l] & ~BIT(c) & ~hfwd
  :: a_inv == INV_ALL -> hinv = d_sh[l] & ~hfwd
  :: else -> hinv = 0
  fi;
  hn = 0;
  for (hk : 0 .. NCLI - 1) {
    if
    :: (hinv >> hk) & 1 ->
       send_snp(hk, SNP_INV, l);
       hn++
    :: else -> skip
    fi
  };
  t_acks[l] = hn;
  t_invset[l] = hinv;
  t_relay[l] = ((a_rsp == RSP_DATA || a_rsp == RSP_GRANT) && m != MSG_ATOMIC);
  if
  :: t_relay[l] -> t_ackcnt[l] = hn
  :: else -> t_ackcnt[l] = 0
  fi;
  /* Directory update. */
  hocc = (d_st[l] != DIR_I);
  if
  :: a_ns != NS_KEEP -> d_st[l] = a_ns
  :: else -> skip
  fi;
  if
  :: a_own == OWN_REQ -> d_own[l] = c
  :: a_own == OWN_NONE -> d_own[l] = NOOWN
  :: else -> skip
  fi;
  if
  :: a_sh == SH_ADD -> d_sh[l] = d_sh[l] | BIT(c)
  :: a_sh == SH_DEL -> d_sh[l] = d_sh[l] & ~BIT(c)
  :: a_sh == SH_ONLY -> d_sh[l] = BIT(c)
  :: a_sh == SH_CLR -> d_sh[l] = 0
  :: else -> skip
  fi;
  /* A way emptied: it is no longer busy, and requests waiting for their set look up again. A
   * busy way that a row leaves valid stays busy until its EVICT. */
  if
  :: d_st[l] == DIR_I ->
     d_busy[l] = 0;
     if
     :: hocc ->
        for (hk : 0 .. NCL - 1) {
          w_set[hk] = 0
        }
     :: else -> skip
     fi
  :: else -> skip
  fi;
  /* Answers that need no snoop answer. */
  if
  :: a_rsp == RSP_DATA && a_dsrc == DSRC_NONE ->
     FAIL("ACTION: DATA without a data source\n")
  :: a_rsp == RSP_DATA && a_dsrc == DSRC_MEM && m != MSG_ATOMIC ->
     send_rsp(c, l, RSP_DATA, a_grant, t_ackcnt[l], mem[l])
  :: a_rsp == RSP_DATA && a_dsrc == DSRC_OWNER && a_fwd == FWD_NONE ->
     FAIL("ACTION: data from the owner without a forward\n")
  :: a_rsp == RSP_GRANT -> send_rsp(c, l, RSP_GRANT, a_grant, t_ackcnt[l], 0)
  :: else -> skip
  fi;
  try_finish(l)
}

/* A request the sender's class or the mode never allows: the row found must be illegal; the
 * error response is delivered at once (the client's request ends, nothing else changes). */
inline refuse(c, l) {
  load_action(row);
  if
  :: row == NOROW || !a_err ->
     printf("TABLE: request no client may send matched a legal row: client %d message %d state %d H%d W%d X%d, ", c, hmsg, hst, hh, hw, hx);
     row_name(row);
     assert(false)
  :: else -> skip
  fi;
  rq_msg[hi] = MSG_NONE;
  rq_val[hi] = 0;
  rq_ill[hi] = 0;
  c_req[hi] = MSG_NONE
}

/* A request a client may send: the row found applies (see serve). */
inline serve_legal(c, l) {
  row_checks(c, hmsg);
  if
  :: hbase == DIR_I && a_ns != NS_KEEP && a_ns != DIR_I && OCCUPIED >= NWAYS ->
     PICK_VICTIM(l);
#if EVICT_INSTALL
     /* install flow: the new line takes the victim's way in this update and the request is
      * served now; the victim line keeps its state in its own entry (d_st with d_busy set,
      * holding no way) until its EVICT; with no victim the request waits for its set */
     if
     :: hv != NOLINE ->
        d_busy[hv] = 1;
        ev_pend[hv]++;
        rq_msg[hi] = MSG_NONE;
        rq_val[hi] = 0;
        apply_row(c, l, hmsg, hpv)
     :: else -> w_set[hi] = 1
     fi
#else
     if
     :: hv != NOLINE ->
        d_busy[hv] = 1;
        ev_pend[hv]++
     :: else -> skip
     fi;
     w_set[hi] = 1
#endif
  :: else ->
     rq_msg[hi] = MSG_NONE;
     rq_val[hi] = 0;
     apply_row(c, l, hmsg, hpv)
  fi
}

/* A request taken from the request network: the table's first matching row applies. A busy
 * way is seen as the state it was made from. A miss whose row allocates a way in a full set
 * starts the eviction of a victim line (any valid, not busy way while a victim entry is free)
 * and waits for a way-free event of the set, as does one that finds no victim
 * (doc/protocol.rst, Back-invalidation). */
inline serve(c, l) {
  hi = IX(c, l);
  hmsg = rq_msg[hi];
  hpv = rq_val[hi];
  if
  :: IS_RC(c) -> hcls = CLASS_RC
  :: else -> hcls = CLASS_MESI
  fi;
  hbase = d_st[l];
  hst = hbase;
  hh = (d_sh[l] >> c) & 1;
  hw = (HAS_OWNER(hbase) && d_own[l] == c);
  hx = ((d_sh[l] & ~BIT(c)) != 0);
  match_row(hcls, hmsg, hst, hh, hw, hx);
  if
  :: rq_ill[hi] -> refuse(c, l)
  :: else -> serve_legal(c, l)
  fi
}

/* The EVICT of a victim line, when it is the head of the line's chain: no requester (H = W =
 * 0); a busy way is seen in its busy form. */
inline serve_evict(l) {
  ev_pend[l]--;
  hbase = d_st[l];
  if
  :: d_busy[l] -> hst = BUSY_FORM(hbase)
  :: else -> hst = hbase
  fi;
  hh = 0;
  hw = 0;
  hx = (d_sh[l] != 0);
  match_row(CLASS_MESI, MSG_EVICT, hst, hh, hw, hx);
  row_checks(NOCLI, MSG_EVICT);
  if
  :: a_rsp != RSP_NONE || a_cmp ->
     printf("ACTION: EVICT row answers a requester, ");
     row_name(row);
     assert(false)
  :: else -> skip
  fi;
  apply_row(NOCLI, l, MSG_EVICT, 0)
}

inline on_inv_ack(c, l) {
  if
  :: !t_busy[l] || ((t_invset[l] >> c) & 1) == 0 ->
     printf("PROTOCOL: INV_ACK from client %d line %d with no Inv\n", c, l);
     assert(false)
  :: else -> skip
  fi;
  t_invset[l] = t_invset[l] & ~BIT(c);
  t_acks[l]--;
  if
  :: t_relay[l] -> rs_ia[IX(t_req[l], l)]++
  :: else -> skip
  fi;
  try_finish(l)
}

inline on_snp_data(c, l) {
  hi = IX(c, l);
  if
  :: !t_busy[l] || !t_fwd[l] || t_fwdto[l] != c ->
     printf("PROTOCOL: forwarded data from client %d line %d with no forward\n", c, l);
     assert(false)
  :: else -> skip
  fi;
  t_fwd[l] = 0;
  t_fgot[l] = 1;
  t_fval[l] = ch_sv[hi];
  t_fdirty[l] = (ch_snp[hi] == ANS_DIRTY);
  ch_snp[hi] = ANS_NONE;
  ch_sv[hi] = 0;
  load_action(t_row[l]);
  if
  :: a_rsp == RSP_DATA && a_dsrc == DSRC_OWNER && t_msg[l] != MSG_ATOMIC ->
     send_rsp(t_req[l], l, RSP_DATA, a_grant, t_ackcnt[l], t_fval[l])
  :: else -> skip
  fi;
  try_finish(l)
}

inline on_comp_ack(c, l) {
  load_action(t_row[l]);
  if
  :: !t_busy[l] || t_req[l] != c || a_cmp == 0 || t_cack[l] ->
     printf("PROTOCOL: COMP_ACK from client %d line %d not expected\n", c, l);
     assert(false)
  :: else -> skip
  fi;
  t_cack[l] = 1;
  try_finish(l)
}

proctype home() {
end_home:
  do
  :: atomic { ANY_REQ -> PICK_REQ; serve(hc, hl); check_inv() }
  :: atomic { ANY_EV -> PICK_EV; serve_evict(hl); check_inv() }
  :: atomic { ANY_IA -> PICK_IA; ch_ia[IX(hc, hl)] = 0; on_inv_ack(hc, hl); check_inv() }
  :: atomic { ANY_SNP -> PICK_SNP; on_snp_data(hc, hl); check_inv() }
  :: atomic { ANY_CA -> PICK_CA; ch_ca[IX(hc, hl)] = 0; on_comp_ack(hc, hl); check_inv() }
  od
}

/* ---------------------------------------------------------------------------------------- */
/* Clients                                                                                   */
/* ---------------------------------------------------------------------------------------- */

inline issue(me, l, m) {
  si = IX(me, l);
  budget[me]--;
  c_req[si] = m;
  rq_msg[si] = m;
  if
  :: m == MSG_PUTM || m == MSG_PUTO -> rq_val[si] = c_val[si]
  :: else -> rq_val[si] = 0
  fi
}

#define CAN_ISSUE(me, l) (c_req[IX(me, l)] == MSG_NONE && budget[me] > 0)

/* A request that no client of the sender's class may send in this mode (ill_left). */
inline issue_illegal(me, l, m) {
  si = IX(me, l);
  ill_left--;
  c_req[si] = m;
  rq_msg[si] = m;
  rq_ill[si] = 1;
  rq_val[si] = 0
}

#define CAN_ISSUE_ILLEGAL(me, l) (c_req[IX(me, l)] == MSG_NONE && ill_left > 0)

/* Answer to a snoop, client to home. */
inline answer_data(me, l, kind) {
  si = IX(me, l);
  if
  :: ch_snp[si] != ANS_NONE -> FAIL("BOUND: two forwarded answers in flight\n")
  :: else -> skip
  fi;
  ch_snp[si] = kind;
  ch_sv[si] = c_val[si]
}

inline answer_inv(me, l) {
  si = IX(me, l);
  if
  :: ch_ia[si] -> FAIL("BOUND: two INV_ACKs in flight\n")
  :: else -> skip
  fi;
  ch_ia[si] = 1
}

inline to_invalid(me, l) {
  c_st[IX(me, l)] = CS_I;
  c_val[IX(me, l)] = 0
}

/* doc/protocol.rst, Client behaviour on snoops. A line with a Put outstanding answers from the
 * state it had before the Put; an Inv to a line whose GetM from S or F is outstanding moves it
 * to I (SM_AD to IM_AD). */
inline mesi_snoop(me, op, l) {
  si = IX(me, l);
  if
  :: op == SNP_FWD_GETS ->
     if
     :: c_st[si] == CS_M || c_st[si] == CS_E ->
        if
        :: c_st[si] == CS_M -> answer_data(me, l, ANS_DIRTY)
        :: else -> answer_data(me, l, ANS_CLEAN)
        fi;
        si = IX(me, l);
        if
        :: MODE == PROTO_MOESI -> c_st[si] = CS_O
        :: else -> c_st[si] = CS_S
        fi
     :: c_st[si] == CS_O -> answer_data(me, l, ANS_DIRTY)
     :: c_st[si] == CS_F ->
        answer_data(me, l, ANS_CLEAN);
        c_st[IX(me, l)] = CS_S
     :: else ->
        printf("CLIENT: Fwd-GetS to client %d line %d in state %d (request %d): no client behaviour\n", me, l, c_st[si], c_req[si]);
        assert(false)
     fi
  :: op == SNP_FWD_GETM ->
     if
     :: c_st[si] == CS_M || c_st[si] == CS_O ->
        answer_data(me, l, ANS_DIRTY);
        to_invalid(me, l)
     :: c_st[si] == CS_E ->
        answer_data(me, l, ANS_CLEAN);
        to_invalid(me, l)
     :: else ->
        printf("CLIENT: Fwd-GetM to client %d line %d in state %d (request %d): no client behaviour\n", me, l, c_st[si], c_req[si]);
        assert(false)
     fi
  :: op == SNP_INV ->
     if
     :: c_st[si] == CS_S || c_st[si] == CS_F || c_st[si] == CS_I ->
        answer_inv(me, l);
        to_invalid(me, l)
     :: else ->
        printf("CLIENT: Inv to client %d line %d in state %d (request %d): no client behaviour\n", me, l, c_st[si], c_req[si]);
        assert(false)
     fi
  fi
}

/* DATA or GRANT and all relayed Inv-Acks: install the grant and send COMP_ACK (rule 6). */
inline try_complete(me, l) {
  si = IX(me, l);
  if
  :: c_dat[si] && c_got[si] == c_need[si] ->
     if
     :: c_req[si] == MSG_GETS ->
        if
        :: c_gr[si] == GRANT_S -> c_st[si] = CS_S
        :: c_gr[si] == GRANT_E -> c_st[si] = CS_E
        :: c_gr[si] == GRANT_F -> c_st[si] = CS_F
        fi;
        c_val[si] = c_dv[si]
     :: c_req[si] == MSG_GETM ->
        c_st[si] = CS_M;
        c_val[si] = c_dv[si]
     :: c_req[si] == MSG_GETV ->
        if
        :: c_dv[si] == 0 ->
           printf("DATA-VALUE: GetV of client %d line %d returned a stale line\n", me, l);
           assert(false)
        :: else -> skip
        fi;
        c_st[si] = CS_V
     :: c_req[si] == MSG_ATOMIC -> skip
     fi;
     c_req[si] = MSG_NONE;
     c_dat[si] = 0;
     c_gr[si] = 0;
     c_need[si] = 0;
     c_got[si] = 0;
     c_dv[si] = 0;
     if
     :: ch_ca[si] -> FAIL("BOUND: two COMP_ACKs in flight\n")
     :: else -> ch_ca[si] = 1
     fi
  :: else -> skip
  fi
}

/* A home-to-client response, checked against the request outstanding. */
inline client_rsp(me, l) {
  si = IX(me, l);
  rk = rs_kind[si];
  rg = rs_gr[si];
  rn = rs_n[si];
  rv = rs_v[si];
  rs_kind[si] = RSP_NONE;
  rs_gr[si] = 0;
  rs_n[si] = 0;
  rs_v[si] = 0;
  if
  :: rk == RSP_DATA ->
     if
     :: !IS_GET(c_req[si]) || c_dat[si] ->
        printf("CLIENT: DATA to client %d line %d with request %d\n", me, l, c_req[si]);
        assert(false)
     :: (c_req[si] == MSG_GETS && !(rg == GRANT_S || rg == GRANT_E ||
                                    (rg == GRANT_F && MODE == PROTO_MESIF))) ||
        (c_req[si] == MSG_GETM && rg != GRANT_M) ||
        (c_req[si] == MSG_GETV && rg != GRANT_V) ||
        (c_req[si] == MSG_ATOMIC && rg != GRANT_NONE) ->
        printf("CLIENT: grant %d not allowed for request %d of client %d\n", rg, c_req[si],
               me);
        assert(false)
     :: else -> skip
     fi;
     c_dat[si] = 1;
     c_gr[si] = rg;
     c_need[si] = rn;
     c_dv[si] = rv
  :: rk == RSP_GRANT ->
     if
     :: c_req[si] != MSG_GETM || c_st[si] != CS_O || rg != GRANT_M || c_dat[si] ->
        printf("CLIENT: GRANT to client %d line %d in state %d with request %d\n", me, l,
               c_st[si], c_req[si]);
        assert(false)
     :: else -> skip
     fi;
     c_dat[si] = 1;
     c_gr[si] = rg;
     c_need[si] = rn;
     c_dv[si] = c_val[si]
  :: rk == RSP_PUT_ACK ->
     if
     :: !IS_PUT(c_req[si]) ->
        printf("CLIENT: PUT_ACK to client %d line %d with request %d\n", me, l, c_req[si]);
        assert(false)
     :: else -> skip
     fi;
     to_invalid(me, l);
     c_req[si] = MSG_NONE
  :: rk == RSP_COMP ->
     if
     :: c_req[si] != MSG_PUTV ->
        printf("CLIENT: COMP to client %d line %d with request %d\n", me, l, c_req[si]);
        assert(false)
     :: else -> skip
     fi;
     c_st[si] = CS_I;
     c_req[si] = MSG_NONE
  fi;
  if
  :: c_dat[si] && c_got[si] > c_need[si] ->
     printf("CLIENT: more Inv-Acks than the ack count at client %d line %d\n", me, l);
     assert(false)
  :: else -> skip
  fi;
  try_complete(me, l)
}

inline client_ack(me, l) {
  si = IX(me, l);
  rs_ia[si]--;
  if
  :: !IS_GET(c_req[si]) || (c_dat[si] && c_got[si] >= c_need[si]) ->
     printf("CLIENT: relayed INV_ACK to client %d line %d not expected\n", me, l);
     assert(false)
  :: else -> skip
  fi;
  c_got[si]++;
  try_complete(me, l)
}

/* MESI-class client, one line: requests, stores, responses. */
inline mesi_line(me, l) {
  if
  :: atomic { CAN_ISSUE(me, l) && c_st[IX(me, l)] == CS_I -> issue(me, l, MSG_GETS) }
  :: atomic { CAN_ISSUE(me, l) && c_st[IX(me, l)] == CS_I -> issue(me, l, MSG_GETM) }
  :: atomic { CAN_ISSUE(me, l) && (c_st[IX(me, l)] == CS_S || c_st[IX(me, l)] == CS_F ||
                                   c_st[IX(me, l)] == CS_O) -> issue(me, l, MSG_GETM) }
  :: atomic { CAN_ISSUE(me, l) && (c_st[IX(me, l)] == CS_S || c_st[IX(me, l)] == CS_F) ->
              issue(me, l, MSG_PUTS) }
  :: atomic { CAN_ISSUE(me, l) && c_st[IX(me, l)] == CS_E -> issue(me, l, MSG_PUTE) }
  :: atomic { CAN_ISSUE(me, l) && c_st[IX(me, l)] == CS_M -> issue(me, l, MSG_PUTM) }
  :: atomic { CAN_ISSUE(me, l) && c_st[IX(me, l)] == CS_O -> issue(me, l, MSG_PUTO) }
  :: atomic { MESI_ATOMIC && CAN_ISSUE(me, l) && (c_st[IX(me, l)] == CS_I ||
              c_st[IX(me, l)] == CS_S || c_st[IX(me, l)] == CS_F) ->
              issue(me, l, MSG_ATOMIC) }
#ifndef MODE_MOESI
  :: atomic { CAN_ISSUE_ILLEGAL(me, l) -> issue_illegal(me, l, MSG_PUTO) }
#endif
  /* Stores: E upgrades silently to M; a store in M is a new last write while another copy
   * still holds the previous one (a store that changes no copy is the same state). */
  :: atomic { c_req[IX(me, l)] == MSG_NONE && c_st[IX(me, l)] == CS_E ->
              c_st[IX(me, l)] = CS_M;
              write_line(l);
              c_val[IX(me, l)] = 1;
              check_inv() }
  :: atomic { c_req[IX(me, l)] == MSG_NONE && c_st[IX(me, l)] == CS_M &&
              (OTHER_COPY(l) || CVAL_SUM(l) > 1) ->
              write_line(l);
              c_val[IX(me, l)] = 1;
              check_inv() }
  :: atomic { rs_kind[IX(me, l)] != RSP_NONE -> client_rsp(me, l); check_inv() }
  :: atomic { rs_ia[IX(me, l)] > 0 -> client_ack(me, l); check_inv() }
  fi
}

/* Release-consistency client, one line: GetV (acquire refill), PutV (release, or an I/O
 * write-unique from I), ATOMIC, self-invalidation of V. The home does not track it. */
inline rc_line(me, l) {
  if
  :: atomic { CAN_ISSUE(me, l) && c_st[IX(me, l)] == CS_I -> issue(me, l, MSG_GETV) }
  :: atomic { CAN_ISSUE(me, l) && (c_st[IX(me, l)] == CS_I || c_st[IX(me, l)] == CS_V) ->
              issue(me, l, MSG_PUTV) }
  :: atomic { CAN_ISSUE(me, l) && c_st[IX(me, l)] == CS_I -> issue(me, l, MSG_ATOMIC) }
  :: atomic { CAN_ISSUE_ILLEGAL(me, l) -> issue_illegal(me, l, MSG_GETS) }
  :: atomic { c_req[IX(me, l)] == MSG_NONE && c_st[IX(me, l)] == CS_V ->
              c_st[IX(me, l)] = CS_I }
  :: atomic { rs_kind[IX(me, l)] != RSP_NONE -> client_rsp(me, l); check_inv() }
  :: atomic { rs_ia[IX(me, l)] > 0 -> client_ack(me, l); check_inv() }
  fi
}

proctype mesi(byte me) {
end_mesi:
  do
  :: atomic { snp[me]?sop, sl -> mesi_snoop(me, sop, sl); check_inv() }
  CLIENT_LINES(mesi_line, me)
  od
}

proctype rc(byte me) {
end_rc:
  do
  :: atomic { snp[me]?sop, sl ->
              printf("CLIENT: snoop %d to release-consistency client %d line %d\n", sop, me,
                     sl);
              assert(false) }
  CLIENT_LINES(rc_line, me)
  od
}

/* ---------------------------------------------------------------------------------------- */
/* Final state: nothing can move. Every request answered, nothing in flight, the last write  */
/* kept, the directory agreeing with the clients.                                            */
/* ---------------------------------------------------------------------------------------- */
proctype final() {
  timeout;
  atomic {
    for (cl : 0 .. NLINES - 1) {
      if
      :: ev_pend[cl] != 0 || d_busy[cl] ->
         printf("UNANSWERED: line %d EVICT never served (%d waiting, busy %d)\n", cl, ev_pend[cl], d_busy[cl]);
         assert(false)
      :: else -> skip
      fi;
      if
      :: t_busy[cl] ->
         printf("UNANSWERED: line %d transaction of client %d message %d never ends (acks %d, forward %d, comp_ack %d)\n", cl, t_req[cl], t_msg[cl], t_acks[cl],
                t_fwd[cl], t_cack[cl]);
         assert(false)
      :: else -> skip
      fi;
      cr = 0;
      for (ck : 0 .. NCLI - 1) {
        ci = IX(ck, cl);
        if
        :: c_req[ci] != MSG_NONE || rq_msg[ci] != MSG_NONE ->
           printf("UNANSWERED: request %d of client %d line %d\n", c_req[ci], ck, cl);
           assert(false)
        :: else -> skip
        fi;
        if
        :: rs_kind[ci] != RSP_NONE || rs_ia[ci] != 0 || ch_ia[ci] || ch_snp[ci] != ANS_NONE ||
           ch_ca[ci] ->
           printf("DEADLOCK: message to or from client %d line %d never taken\n", ck, cl);
           assert(false)
        :: else -> skip
        fi;
        if
        :: ck < NMESI && READABLE(c_st[ci]) -> cr++
        :: else -> skip
        fi;
        /* The inclusive directory lists exactly the MESI-class holders, with their roles. */
        if
        :: ck < NMESI && (READABLE(c_st[ci]) != ((d_sh[cl] >> ck) & 1)) ->
           printf("DIRECTORY: client %d line %d state %d, sharer bit %d\n", ck, cl, c_st[ci],
                  (d_sh[cl] >> ck) & 1);
           assert(false)
        :: ck < NMESI && (c_st[ci] == CS_E || c_st[ci] == CS_M) &&
           !(d_st[cl] == DIR_EM && d_own[cl] == ck) ->
           printf("DIRECTORY: client %d line %d in E or M, directory %d owner %d\n", ck, cl,
                  d_st[cl], d_own[cl]);
           assert(false)
        :: ck < NMESI && (c_st[ci] == CS_O || c_st[ci] == CS_F) &&
           !(HAS_OWNER(d_st[cl]) && d_own[cl] == ck) ->
           printf("DIRECTORY: client %d line %d in O or F, directory %d owner %d\n", ck, cl,
                  d_st[cl], d_own[cl]);
           assert(false)
        :: else -> skip
        fi
      };
      if
      :: cr == 0 && mem[cl] == 0 ->
         printf("DATA-VALUE: line %d: the last write is lost (no holder, memory stale)\n", cl);
         assert(false)
      :: else -> skip
      fi
    };
    for (ck : 0 .. NCLI - 1) {
      if
      :: len(snp[ck]) > 0 ->
         printf("DEADLOCK: snoop to client %d never taken\n", ck);
         assert(false)
      :: else -> skip
      fi
    }
  }
}

init {
  atomic {
    for (cl : 0 .. NLINES - 1) {
      d_st[cl] = DIR_I;
      d_own[cl] = NOOWN;
      d_sh[cl] = 0;
      mem[cl] = 1
    };
    for (ci : 0 .. NCL - 1) {
      rq_msg[ci] = MSG_NONE;
      c_req[ci] = MSG_NONE;
      c_st[ci] = CS_I
    };
    for (ck : 0 .. NMESI - 1) {
      budget[ck] = BUDGET
    };
    for (ck : NMESI .. NCLI - 1) {
      budget[ck] = BUDGET_RC
    };
    run home();
    for (ck : 0 .. NMESI - 1) {
      run mesi(ck)
    };
    for (ck : NMESI .. NCLI - 1) {
      run rc(ck)
    };
    run final()
  }
}

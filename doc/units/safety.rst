Safety manager
==============

Not yet implemented, apart from the sticky fault status in the register block. This page is
its specification.

Function
--------

- Timeouts per tracker entry: request (HN_TMO_REQ, from allocation to completion), snoop
  (HN_TMO_SNP, from a snoop's issue to its answer) and memory (HN_TMO_MEM, from AR/AW to the
  last R beat or B). A value of 0 disables a timer. A timeout completes the entry with an error
  (DATA with ``err`` set, or an error completion) so that no client or memory hang spreads.
- Checks: parity on every coherent link (already in the ingress and RSP intake), illegal
  messages (opcode, ID, message for the state), directory errors (snoop-filter double-bit
  errors, illegal states).
- Fault collector: every event has a class (correctable, uncorrectable, fatal) and a source;
  HN_FLT_LOG0..2 keep the first error ({class, source, port, tracker entry, address}),
  HN_FLT_OVF the overflow; ``irq_fault`` for every enabled class, ``fault_n`` for fatal ones.
  Example from the requirements: a dead snoop target reads back as
  HN_FLT_LOG0 = {class=UNCORR, src=SNP_TMO, port=3, trk=41, addr}.
- Error injection: HN_ERRINJ.SEL = SF_SGL or SF_DBL flips one or two bits of the next
  snoop-filter lookup's read, CCP_PAR the parity of the next home output, so software can prove
  the detectors work.
- Port isolation (HN_ISO): a failed client is fenced (its REQ is no longer admitted and its
  snoops are answered by the home), its waiters complete with error, and the lines it owned are
  poisoned in memory.

Detection-to-report latency: at most the programmed timeout plus a fixed number of cycles of
the collector (to be stated when built).

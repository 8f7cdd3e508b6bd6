"""atomic_snp_stall_mem_tmo: 4 ATOMIC ADD of lines another MESI-class port holds alone in S,
while that port holds its SNP link not ready for 1,500 cycles, HN_TMO_MEM = 300, memory
answering each read in 10 to 30 cycles: each ATOMIC's line from memory waits for the sharer's
Inv-Ack longer than HN_TMO_MEM; each ATOMIC gets its old line (memory's values) as DATA, none
RSPH_ERR, memory holds the results and HN_FLT_STATUS stays 0. The case and its checks:
ehn_dat_stall_tmo.py. Needs two MESI-class ports: skipped in edge-pair.
"""

import pyuvm

from dv.tests.top.ehn_dat_stall_tmo import DatStallTmoTest, skip_atomic_snp

SEED = 4517


@pyuvm.test(skip=skip_atomic_snp("atomic_snp_stall_mem_tmo"))
class AtomicSnpStallMemTmo(DatStallTmoTest):
    SEED = SEED
    KIND = "atomic_snp"
    REGION = 0x6_4560_0000

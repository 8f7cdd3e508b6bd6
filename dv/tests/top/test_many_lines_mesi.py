"""many_lines_mesi: directory mode MESI (HN_MODE.PROTO = PROTO_MESI).

Random loads, stores, upgrades and replacements from every coherent port on a pool of lines
far larger than the snoop filter (edge-pair: 4 x SF_SETS x SF_WAYS lines; soc-cluster: a few
sets with 4 x SF_WAYS lines each), so that allocating misses evict all the time; with
backpressure on every link. Pool, checks and the eviction counts required are in
ehn_many_lines.py.
"""

import pyuvm

from dv.env.ehn_defs import D
from dv.tests.top.ehn_many_lines import EhnManyLinesTest

SEED = 2911


@pyuvm.test()
class ManyLinesMesi(EhnManyLinesTest):
    SEED = SEED
    PROTO = D.PROTO_MESI

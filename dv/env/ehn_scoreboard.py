"""Scoreboard of Ermine-HN: feeds the reference model and fails the test on any mismatch.

Interface (the env and the monitors use nothing else):

- ``setup(n_ccp, proto, port_classes, seed, client_views, trk_depth)`` once before the run
  phase (``trk_depth`` tells the model which hids are victim entries);
  ``proto`` is HN_MODE.PROTO, ``port_classes`` the HN_PORTCFGn.CLASS values, ``seed`` the
  seed of dv.env.ehn_mem_pattern.line_pattern, ``client_views`` a list, one per coherent
  port, of objects with ``.port``, ``.line_state(line_addr)`` ('I', 'S', 'E', 'M', 'O', 'F'
  or 'V') and ``.line_data(line_addr)`` (64 bytes or None); ``line_addr`` is the line's byte
  address. A client reports the state it may use: a Get still waiting for its data or
  Inv-Acks reports the state held before it.
- ``ccp_export``: analysis export taking dv.env.ehn_txn.CcpMsg (one per handshake on req,
  snp, hrsp and crsp; one per completed line on hdat and cdat), in the order observed.
- ``mem_export``: analysis export taking dv.env.ehn_txn.MemMsg (one per completed burst).
- ``write_io(iop, msg)``: the I/O bridge's line requests (dv/env/ehn_iob_monitor.py), when
  ``setup`` was given ``n_iop``.
- ``on_reset(mem_line=None)`` when the test asserts the resets (see its docstring).

check_phase runs the model's end-of-test checks (every request answered exactly once, every
snoop answered, every memory write seen, SWMR and directory agreement on every line touched)
and raises if any check failed; the env must let memory writes drain before it ends the run
phase. report_phase logs the counts. The checks themselves are in dv/model/ehn_model.py.
"""

import pyuvm
from pyuvm import uvm_component, uvm_subscriber

from dv.model.ehn_model import EhnModel

MAX_LOGGED = 50


class EhnScoreboard(uvm_component):
    def __init__(self, name, parent):
        super().__init__(name, parent)
        self.model = None
        self.ccp_export = uvm_subscriber.uvm_AnalysisImp("ccp_export", self, self.write_ccp)
        self.mem_export = uvm_subscriber.uvm_AnalysisImp("mem_export", self, self.write_mem)
        self._reported = 0

    def setup(self, n_ccp, proto, port_classes, seed, client_views, trk_depth=None, n_iop=0):
        self.model = EhnModel(n_ccp, proto, port_classes, seed, client_views=client_views,
                              trk_depth=trk_depth, n_iop=n_iop)

    def expect_dir_error(self, line_addr, recall=True):
        """The test damaged the line's directory way (EhnModel.expect_dir_error)."""
        self._need_model()
        self.model.expect_dir_error(line_addr, recall)

    def expect_sf_dbl(self, sf_sets, set_idx=None):
        """HN_ERRINJ SF_DBL was armed (EhnModel.expect_sf_dbl)."""
        self._need_model()
        self.model.expect_sf_dbl(sf_sets, set_idx)

    def clear_dir_error(self, line_addr):
        """The line's directory error is over (EhnModel.clear_dir_error)."""
        self._need_model()
        self.model.clear_dir_error(line_addr)

    def expect_fault_line(self, line_addr):
        """A fault test made the line lost (EhnModel.expect_fault_line)."""
        self._need_model()
        self.model.expect_fault_line(line_addr)

    def expect_snp_tmo(self, port, line_addr):
        """The port never answers an Inv of the line; the snoop timeout answers it for the
        port (EhnModel.expect_snp_tmo)."""
        self._need_model()
        self.model.expect_snp_tmo(port, line_addr)

    def expect_drop_next(self, port):
        """The home drops the port's next REQ by an injection (EhnModel.expect_drop_next)."""
        self._need_model()
        self.model.expect_drop_next(port)

    def release_port(self, port, line_addrs):
        """The port left isolation with its client reset (EhnModel.release_port)."""
        self._need_model()
        self.model.release_port(port, line_addrs)

    def on_reset(self, mem_line=None, proto=None):
        """The home is being reset: the model starts again (EhnModel.after_reset).

        Call it when both resets are asserted, before the simulation moves on, with the
        clients and memory agents dropping everything in flight (the env's reset() does).
        Dropped: every request, WR_DATA, snoop and memory read in flight, the directory (all
        lines I) and the model's expectations of the client states; the fresh model has the
        same parameters, seed and client views (``proto``, when given, is the directory mode
        of the bring-up after the reset). Kept: the errors, notes and counts so far.

        Memory: a write the home accepted before the reset may or may not have reached
        memory. Without ``mem_line`` the model assumes memory holds its image for every line
        with no write in flight, and reports an error if a line with a write in flight is
        used after the reset (the traffic after the reset must keep off those lines, as
        test_reset_traffic does: its lines after the reset are disjoint from those before).
        ``mem_line(line_addr)``, e.g. the memory store's ``line``, gives the memory agent's
        actual contents (64 bytes) at the reset; the model then takes every cut line from it
        and reports a settled line whose contents differ from its image.
        """
        self._need_model()
        self.model = self.model.after_reset(mem_line, proto)
        self._log_new_errors()
        self.logger.info(self.model.notes[-1])

    def _need_model(self):
        if self.model is None:
            raise pyuvm.UVMError(f"{self.get_full_name()}: setup() was not called")

    def _log_new_errors(self):
        errs = self.model.errors
        while self._reported < len(errs) and self._reported < MAX_LOGGED:
            self.logger.error(errs[self._reported])
            self._reported += 1

    def write_ccp(self, msg):
        self._need_model()
        self.model.ccp(msg)
        self._log_new_errors()

    def write_io(self, iop, msg):
        """A line request message of I/O port iop (EhnModel.io; dv/env/ehn_iob_monitor.py)."""
        self._need_model()
        self.model.io(iop, msg)
        self._log_new_errors()

    def write_mem(self, msg):
        self._need_model()
        self.model.mem(msg)
        self._log_new_errors()

    def check_phase(self):
        self._need_model()
        self.model.finish()
        self._log_new_errors()
        for note in self.model.notes:
            self.logger.info(note)
        errs = self.model.errors
        if errs:
            raise pyuvm.UVMError(f"{self.get_full_name()}: {len(errs)} reference-model "
                                 f"check(s) failed; first: {errs[0]}")

    def report_phase(self):
        if self.model is None:
            return
        s = self.model.stats
        self.logger.info(
            f"requests {s['requests']}, grants {s['grants']}, grant checks "
            f"{s['grant_checks']}, data checks {s['data_checks']}, SWMR checks "
            f"{s['swmr_checks']}, coherence checks {s['coherence_checks']}, memory write "
            f"checks {s['mem_write_checks']}, poison checks {s['poison_checks']}, resets "
            f"{s['resets']}, errors {len(self.model.errors)}")
        rows = sorted((k[4:], v) for k, v in s.items() if k.startswith("row."))
        self.logger.info("rows applied: " + ", ".join(f"{k} {v}" for k, v in rows))

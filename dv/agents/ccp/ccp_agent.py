"""Coherent client agent: driver, monitor and Python client cache of one coherent port."""

from pyuvm import uvm_agent

from dv.agents.ccp.ccp_client_cache import CcpClientCache
from dv.agents.ccp.ccp_driver import CcpDriver
from dv.agents.ccp.ccp_monitor import CcpMonitor


class CcpAgent(uvm_agent):
    def __init__(self, name, parent, port=0, rc=False):
        super().__init__(name, parent)
        self.port = port
        self.rc = rc
        self.cache = None

    def build_phase(self):
        self.driver = CcpDriver("driver", self, port=self.port)
        self.monitor = CcpMonitor("monitor", self, port=self.port)

    def bind(self, scope, engine, seed, proto, errors, progress):
        """Attach to g_ccp[port] of the wrapper; create the client cache."""
        self.driver.bind(scope, engine, seed)
        self.monitor.bind(scope)
        self.monitor.driver = self.driver
        self.monitor.errors = errors
        engine.add_port(self.port, self.monitor, self.driver)
        self.cache = CcpClientCache(self.port, self.rc, proto, self.driver, errors, progress,
                                    lambda: engine.cycle)
        self.monitor.listener = self.cache.on_msg

    def reset(self):
        self.driver.drive_idle()
        self.monitor.reset()
        self.cache.reset()

"""Channel-level AXI4 master for the I/O ports (on cocotbext-axi channel classes)."""

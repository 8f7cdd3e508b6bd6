`verilator_config
// Signals the top-level testbench reads or writes through the simulator's hierarchy, made
// visible to cocotb's VPI. The top-level builds (dv/run.py) leave out cocotb's blanket
// --public-flat-rw, which keeps every signal of the design visible and unoptimized and made
// the soc-cluster build and its simulations several times slower; only these are public:
// - ehn_tb: the wrapper's per-port signals (g_ccp[n], g_iop[i], g_mem[m]) the agents drive;
// - ehn_top: the wires the fault and timeout probes read (sm_tmo_err_*, flt_dir_*, ...);
// - the ports of the units whose outputs the tests read (doc/test_plan.rst): the snoop
//   filter's lookup handshake, the ingress's and the response input's fault outputs, the
//   I/O bridge's ports (the I/O monitor);
// - the snoop filter's storage: every module under it and the RAM wrappers and macro models,
//   whose arrays the directory-error tests force (dv/tests/top/ehn_sf_inject.py).
public_flat_rw -module "ehn_tb" -var "*"
public_flat_rw -module "ehn_top" -var "*"
public_flat_rw -module "ehn_ingress" -var "*"
public_flat_rw -module "ehn_ccp_rsp_in" -var "*"
public_flat_rw -module "ehn_iob" -var "*"
public_flat_rw -module "ehn_sf*" -var "*"
public_flat_rw -module "ehn_ram_*" -var "*"
public_flat_rw -module "fakeram*" -var "*"
public_flat_rw -module "fakeregfile*" -var "*"
public_flat_rw -module "ehn_asap7_*" -var "*"

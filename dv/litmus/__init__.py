"""Litmus tests for the coherent and I/O ports: parser of the herd X86 format, SC outcome
enumerator, an enumerator for threads on clients of different models (SC, RC), and a runner
that checks the final states observed on client agents and I/O masters."""

from dv.litmus.litmus_asyncio_sim import AsyncioSim
from dv.litmus.litmus_ccp_port import CcpLitmusPort
from dv.litmus.litmus_cocotb_sim import CocotbSim
from dv.litmus.litmus_failure import LitmusFailure
from dv.litmus.litmus_instr import LitmusInstr
from dv.litmus.litmus_iop_port import IopLitmusPort
from dv.litmus.litmus_parser import load_litmus, parse_litmus
from dv.litmus.litmus_rc import kind_outcomes
from dv.litmus.litmus_result import LitmusResult
from dv.litmus.litmus_runner import line_addresses, run_litmus, run_repetition
from dv.litmus.litmus_sc import outcome_text, sc_final_states, sc_outcomes, sc_verdict
from dv.litmus.litmus_schedule import LitmusSchedule, random_placement
from dv.litmus.litmus_syntax_error import LitmusSyntaxError
from dv.litmus.litmus_test_def import LitmusTest
from dv.litmus.litmus_verdict import LitmusVerdict

__all__ = ["AsyncioSim", "CcpLitmusPort", "CocotbSim", "IopLitmusPort", "LitmusFailure",
           "LitmusInstr", "kind_outcomes",
           "LitmusResult", "LitmusSchedule", "LitmusSyntaxError", "LitmusTest",
           "LitmusVerdict", "line_addresses", "load_litmus", "outcome_text", "parse_litmus",
           "random_placement", "run_litmus", "run_repetition", "sc_final_states",
           "sc_outcomes", "sc_verdict"]

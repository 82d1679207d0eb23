"""Command list entries that the bring-up lists leave out."""

import cocotb

from mdc_tb.ddr5 import InitChecker, seq_done, seq_mrw, seq_wait
from mdc_tb.env import Env
from test_top_init import list_acknowledge, load_list, start_list, wait_list_end

ENTRIES = [seq_mrw(0x00, 0x24), seq_wait(0), seq_mrw(0x02, 0x01), seq_wait(0), seq_wait(12), seq_mrw(0x03, 0x10),
           seq_done()]


@cocotb.test()
async def wait_of_zero_has_no_effect(dut):
    """WAIT entries of 0 cycles between MRWs add no distance, and the list ends with DONE."""
    env = Env(dut, "cover_init")
    await env.bring_up(skip_init=False)
    checker = InitChecker(ENTRIES, log=env.log, acknowledge=list_acknowledge(env))
    env.phy.command_listeners.append(checker.command)
    await load_list(env, ENTRIES)

    # Run the list and compare its end state
    await start_list(env)
    status = await wait_list_end(env)
    env.phy.dimm.set_enabled(env.now())
    expected = {"BUSY": 0, "DONE": 1, "ERR": 0, "POINTER": ENTRIES.index(seq_done())}
    env.log.info("INIT_STATUS %s", status)
    if status != expected:
        env.scoreboard.error(f"INIT_STATUS {status} at the end, expected {expected}")

    # Check the MRWs and their distances against the list
    errors = checker.finish()
    for text in errors:
        env.scoreboard.error(f"command list: {text}")
    env.log.info("%d list errors", len(errors))
    env.finish()

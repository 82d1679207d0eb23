"""ALERT replay of a window of PDEs after replays of single power-down entries and exits."""

import random

import cocotb

from mdc_tb.ddr5 import Cmd
from mdc_tb.env import Env
from mdc_tb.rcd import fit
from test_top_replay import bring_up, settle
from test_top_replay_power import LATENCY, check_resume, every_rank_window, single_rank_power_down_replays

# A failed assertion of the design ends the simulator with an error, which fails its whole module,
# so this case has a module of its own


@cocotb.test()
async def power_down_window_after_single_rank_replays(dut):
    """PDE and PDX replays of single ranks, then bad parity on the first PDE after every rank was woken."""
    env = Env(dut, "alert_pd")
    rcd = fit(env, LATENCY)
    await bring_up(env, rcd, latency=LATENCY, registers={"PD_IDLE": 16})
    rng = random.Random(2101)
    await single_rank_power_down_replays(env, rcd, rng)
    await every_rank_window(env, rcd, rng, Cmd.PDE, "powerdown")
    check_resume(env, rcd)
    await env.write_reg("PD_IDLE", 0)
    await env.cycles(100)
    await settle(env, rcd)

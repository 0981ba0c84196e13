"""rst_n in mid-traffic, then a register access and a capture start in the first cycle after reset ends."""

import numpy as np
import pyuvm
from cocotb.triggers import RisingEdge, Timer

import programs
import records
import registers as reg
import stimulus
import top_coverage
from axi_memory import ReadyPattern
from env import CLOCK_PS, Run, TestFailure, watchdog
from test_top_capture import CaptureSpec, CaptureTest
from test_top_corners import capture_end, capture_start


class ResetTest(CaptureTest):
    phase = "accumulation"

    async def first_cycle_access(self, write_address, write_data, read_address):
        """Release rst_n with an AW, a W and an AR already valid, so the block sees them in its first cycle.

        The register agent keeps driving bready and rready; its sinks' queues are emptied afterwards
        so that this response is not taken for one of its own.
        """
        env = self.env
        dut = env.dut
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        dut.s_axil_awaddr.value = write_address
        dut.s_axil_awprot.value = 0
        dut.s_axil_wdata.value = write_data
        dut.s_axil_wstrb.value = 0xF
        dut.s_axil_araddr.value = read_address
        dut.s_axil_arprot.value = 0
        dut.s_axil_awvalid.value = 1
        dut.s_axil_wvalid.value = 1
        dut.s_axil_arvalid.value = 1
        env.ticker.reset_low = False
        env.release_cycle = env.ticker.cycle + 1
        env.monitor.release_cycle = env.release_cycle

        pending = {"aw", "w", "ar", "b", "r"}
        response = read_value = None
        accepted = {}
        deadline = env.release_cycle + 200
        while pending:
            await RisingEdge(dut.clk)
            cycle = env.ticker.cycle + 1
            if "aw" in pending and int(dut.s_axil_awready.value):
                pending.discard("aw")
                accepted["aw"] = cycle
                dut.s_axil_awvalid.value = 0
            if "w" in pending and int(dut.s_axil_wready.value):
                pending.discard("w")
                dut.s_axil_wvalid.value = 0
            if "ar" in pending and int(dut.s_axil_arready.value):
                pending.discard("ar")
                accepted["ar"] = cycle
                dut.s_axil_arvalid.value = 0
            if "b" in pending and int(dut.s_axil_bvalid.value) and int(dut.s_axil_bready.value):
                pending.discard("b")
                response = int(dut.s_axil_bresp.value)
            if "r" in pending and int(dut.s_axil_rvalid.value) and int(dut.s_axil_rready.value):
                pending.discard("r")
                read_value = int(dut.s_axil_rdata.value)
            if cycle > deadline:
                raise TestFailure(f"first-cycle access still waiting for {sorted(pending)} after 200 cycles")
        await RisingEdge(dut.clk)
        env.regs.master.write_if.b_channel.clear()
        env.regs.master.read_if.r_channel.clear()
        self.logger.info(f"reset released at cycle {env.release_cycle}; AW taken at {accepted['aw']}, "
                         f"AR at {accepted['ar']}")
        return response, read_value

    async def reach_phase(self, run, spec):
        env = self.env
        memory = env.memory.model
        if self.phase == "accumulation":
            await env.ticker.until(capture_start(run, spec, 0) + 200)
        elif self.phase == "correlation":
            await env.ticker.until(capture_end(run, spec, 0) + 60)
            status = await env.regs.status()
            if not status & reg.CORRELATING:
                raise TestFailure("STATUS.CORRELATING not set at the reset point, so the test does not reach its case")
        else:
            deadline = env.ticker.cycle + 6000
            while not (memory.outstanding and memory.current_w):
                if env.ticker.cycle > deadline:
                    raise TestFailure("no burst in flight to reset into")
                await env.ticker.wait(1)
        top_coverage.sample_reset(self.phase)

    async def scenario(self):
        env = self.env
        memory = env.memory.model
        rng = np.random.default_rng(41)
        spec = CaptureSpec(255, [programs.mseq(8, seed=6)], periods=4, paths=[stimulus.random_paths(rng, 3, 80, 40)])
        await self.setup_ring(records.RAW, 255, 1)
        if self.phase == "bursts":
            memory.w_ready = ReadyPattern(env.rng, probability=0.3)
            memory.b_ready_latency = (40, 120)
        await env.program(spec.registers())
        run = await env.start_run(spec.stream_factory(6), kind=reg.RUN_CONTINUOUS, captures=6)
        await self.reach_phase(run, spec)

        # Reset in the middle of a cycle; what was published before it has been checked
        await env.ring.stop()
        env.converter.play(None)
        await Timer(CLOCK_PS // 3, unit="ps")
        env.dut.rst_n.value = 0
        env.ticker.reset_low = True
        await env.ticker.wait(5)
        memory.w_ready = ReadyPattern(env.rng)
        memory.b_ready_latency = (0, 4)
        memory.hold = lambda burst: False
        self.logger.info(f"{len(env.scoreboard.received)} records before the reset")

        response, identity = await self.first_cycle_access(reg.offset("CTRL"), reg.START, reg.offset("ID"))
        if response != reg.OKAY or identity != reg.REGISTERS["ID"].reset:
            raise TestFailure(f"first-cycle access: START answered {response}, ID read {identity:#x}")

        # Everything starts again: program during CLEAR, while the START waits for READY
        env.scoreboard.new_epoch()
        env.sequence = 0
        env.regs.shadow = {}
        env.regs.committed = {}
        status = await env.regs.status()
        if reg.status_state(status) not in (reg.STATE_CLEAR, reg.STATE_PENDING):
            raise TestFailure(f"state {reg.status_state(status)} right after reset with a START held")
        for name in ("CAPTURES_STARTED", "RECORDS_PUBLISHED", "RING_PRODUCER", "IRQ_STATUS", "CAPTURES_DROPPED"):
            value = await env.regs.read(name)
            if value != 0:
                raise TestFailure(f"{name} reads {value} after reset")
        await env.measure_time_zero()
        await env.ring.configure(env.ring.base, env.ring.stride, env.ring.count)
        await env.program({reg.offset("PERIODS"): spec.periods, **spec.slots[0].registers(0)})
        status = await env.regs.status()
        if status & reg.READY:
            raise TestFailure("READY rose before the 512-cycle buffer clear could have finished")
        env.ring.run()

        # The held START becomes a single capture when READY rises
        await env.regs.wait_state(reg.STATE_RUN, limit=2000)
        origin = env.ticker.cycle + 3
        stream = spec.stream_factory(1)(origin)
        env.converter.play(stream)
        config = env.committed_config()
        env.scoreboard.add_run(Run(stream, origin, config.run, config, 0, 1, env.slot_kinds(config)))
        env.sequence = 1
        await env.wait_records([0], 6000)
        await env.regs.wait_state(reg.STATE_IDLE, limit=4000)
        await env.settle()
        record = env.scoreboard.received[0]
        if record.slot != 0:
            raise TestFailure(f"first record after reset went to slot {record.slot}")


@pyuvm.test(**watchdog(40_000))
class ResetDuringAccumulation(ResetTest):
    phase = "accumulation"


@pyuvm.test(**watchdog(40_000))
class ResetDuringCorrelation(ResetTest):
    phase = "correlation"


@pyuvm.test(**watchdog(40_000))
class ResetDuringBursts(ResetTest):
    phase = "bursts"

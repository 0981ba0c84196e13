"""Reset from unknown state: every control output known once rst_n has been low."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer

import registers as reg
from env import CLOCK_PS

RESET_CYCLES = 8
WATCH_CYCLES = 1200
CONTROL_OUTPUTS = (
    "s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_bresp", "s_axil_arready",
    "s_axil_rvalid", "s_axil_rresp", "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "irq",
)
SLAVE_INPUTS_IDLE = {
    "s_axil_awvalid": 0, "s_axil_wvalid": 0, "s_axil_bready": 1, "s_axil_arvalid": 0,
    "s_axil_rready": 1, "s_axil_awaddr": 0, "s_axil_awprot": 0, "s_axil_wdata": 0,
    "s_axil_wstrb": 0, "s_axil_araddr": 0, "s_axil_arprot": 0,
}
MASTER_INPUTS_IDLE = {"m_axi_awready": 0, "m_axi_wready": 0, "m_axi_bvalid": 0, "m_axi_bid": 0,
                      "m_axi_bresp": 0}


def unknown_outputs(dut):
    return [name for name in CONTROL_OUTPUTS if not getattr(dut, name).value.is_resolvable]


async def read_register(dut, offset):
    """One AXI4-Lite read; the data and response must be known."""
    dut.s_axil_araddr.value = offset
    dut.s_axil_arvalid.value = 1
    for _ in range(64):
        await RisingEdge(dut.clk)
        if int(dut.s_axil_arready.value):
            break
    else:
        raise AssertionError(f"read of 0x{offset:03x} never accepted")
    dut.s_axil_arvalid.value = 0
    for _ in range(64):
        if dut.s_axil_rvalid.value.is_resolvable and int(dut.s_axil_rvalid.value):
            break
        await RisingEdge(dut.clk)
    else:
        raise AssertionError(f"read of 0x{offset:03x} never answered")
    data, response = dut.s_axil_rdata.value, dut.s_axil_rresp.value
    assert data.is_resolvable and response.is_resolvable, \
        f"read of 0x{offset:03x} returned data {data} response {response}"
    await RisingEdge(dut.clk)
    return int(data), int(response)


@cocotb.test()
async def reset_from_unknown(dut):
    """Every register starts unknown. rst_n goes low with the clock running and every control
    output must be known from the first edge after its release, through the buffer clear, with
    STATUS and IRQ_STATUS readable and known."""
    # Inputs stay undriven for the first few nanoseconds, then idle with rst_n low
    await Timer(3, unit="ns")
    assert unknown_outputs(dut), "outputs already known before reset: the run did not start from X"
    dut.rst_n.value = 0
    dut.adc_valid.value = 0
    dut.adc_data.value = 0
    dut.trigger_in.value = 0
    for name, value in {**SLAVE_INPUTS_IDLE, **MASTER_INPUTS_IDLE}.items():
        getattr(dut, name).value = value
    await Timer(2, unit="ns")
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
    for _ in range(RESET_CYCLES):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1

    for cycle in range(WATCH_CYCLES):
        await RisingEdge(dut.clk)
        unknown = unknown_outputs(dut)
        assert not unknown, f"cycle {cycle} after reset: unknown {', '.join(unknown)}"
        assert int(dut.m_axi_awvalid.value) == 0 and int(dut.m_axi_wvalid.value) == 0, \
            f"cycle {cycle} after reset: the write master is active with no run"
        assert int(dut.irq.value) == 0, f"cycle {cycle} after reset: irq asserted"

    status, response = await read_register(dut, reg.REGISTERS["STATUS"].offset)
    assert response == reg.OKAY, f"STATUS read answered {response}"
    assert status & reg.READY, f"STATUS 0x{status:08x} is not READY {WATCH_CYCLES} cycles after reset"
    assert reg.status_state(status) == reg.STATE_IDLE, f"STATUS 0x{status:08x} is not IDLE"
    irq_status, response = await read_register(dut, reg.REGISTERS["IRQ_STATUS"].offset)
    assert response == reg.OKAY and irq_status == 0, f"IRQ_STATUS 0x{irq_status:08x}, response {response}"
    identity, _ = await read_register(dut, reg.REGISTERS["ID"].offset)
    assert identity == reg.REGISTERS["ID"].reset, f"ID 0x{identity:08x}"
    dut._log.info(f"control outputs known for {WATCH_CYCLES} cycles after reset, STATUS 0x{status:08x}")

# Link partner loopback, a check of the harness without the switch

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.pcie.core import Device, RootComplex
from cocotbext.pcie.core.dllp import FcType

from kus_link import LinkPartner
from test_kus_enum import (CLOCK_PS, CONFIG_TIMEOUT_US, ENDPOINT_DEVICE, ENDPOINT_VENDOR,
                           ROOT_CREDITS, Checker, MemoryDevice, memory_traffic,
                           walk_tree)

# Credits of the far partner, standing in for an x16 switch port
FAR_CREDITS = {FcType.P: (320, 2048), FcType.NP: (64, 64), FcType.CPL: (320, 1152)}


async def loop(dut, near, far):
    """Connect the transmit stream of each partner to the receive stream of the other"""
    cycle = 0
    while True:
        await RisingEdge(dut.i_clk)
        cycle += 1
        up = cycle > 20
        near.set_link(up)
        far.set_link(up)
        near.tick()
        far.tick()
        near_out = near.transmit() if up else []
        far_out = far.transmit() if up else []
        far.receive_dws(near_out)
        near.receive_dws(far_out)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def link_loop(dut):
    """Enumerate a memory device through two link partners joined back to back"""
    log = dut._log
    checker = Checker(log)
    cocotb.start_soon(Clock(dut.i_clk, CLOCK_PS, unit="ps").start())

    near = LinkPartner("near", port=0, stack=0, first_seg=0, seg_count=4, credits=ROOT_CREDITS)
    far = LinkPartner("far", port=0, stack=0, first_seg=0, seg_count=4, credits=FAR_CREDITS)
    rc = RootComplex()
    rc.max_payload_size = 2
    rc.make_port().connect(near.model_port)
    ep = MemoryDevice()
    Device(ep).connect(far.model_port)
    cocotb.start_soon(loop(dut, near, far))

    for _ in range(5000):
        await RisingEdge(dut.i_clk)
        if near.active and far.active:
            break
    checker.check(near.active and far.active, "both partners reach DL_Active")
    checker.check(near.scaled and far.scaled, "both partners use Scaled FC")
    for fc_type, expected in FAR_CREDITS.items():
        checker.check(near.recorded.get(fc_type) == expected,
                      "near partner recorded %s credits %s" % (fc_type.name, expected))
    for fc_type, expected in ROOT_CREDITS.items():
        checker.check(far.recorded.get(fc_type) == expected,
                      "far partner recorded %s credits %s" % (fc_type.name, expected))

    await rc.enumerate(timeout=CONFIG_TIMEOUT_US, timeout_unit="us")
    for line in walk_tree(rc.host_bridge.bus):
        log.info("tree: %s", line)
    endpoints = [d for d in rc.host_bridge.bus.children[0].devices] \
        if rc.host_bridge.bus.children else []
    found = checker.check(len(endpoints) == 1 and endpoints[0].vendor_id == ENDPOINT_VENDOR
                          and endpoints[0].device_id == ENDPOINT_DEVICE,
                          "the memory device sits below the root port")
    if found:
        await memory_traffic(rc, rc.find_device(endpoints[0].pcie_id), ep, checker, log)

    await ClockCycles(dut.i_clk, 2500)
    for link in (near, far):
        checker.check(not link.failures, "%s partner saw no fault (%d seen)"
                      % (link.name, len(link.failures)))
        checker.check(link.idle(), "%s partner has nothing unacknowledged" % link.name)
        for fc_type in FcType:
            header, data = link.partner_limit[fc_type]
            checker.check(header.returned() and data.returned(),
                          "%s partner got its %s credits back" % (link.name, fc_type.name))
        log.info("%s statistics: %s", link.name, dict(sorted(link.stats.items())))
    log.info("%d checks passed, %d failed", checker.passes, len(checker.failures))
    assert not checker.failures, "%d checks failed, first: %s" % (
        len(checker.failures), checker.failures[0])

# ONU APB error answers

import cocotb

from env.bench import run

# Unit 5 is gep_mpcp, whose word 0x11 (SYNC_TIME_1G) exists in the OLT build only
MPCP_UNIT = 5
SYNC_TIME_1G_OFFSET = 0x044


@cocotb.test()
async def test_unknown_offset_reads_zero(dut):
    """A read that ends with PSLVERR returns prdata 0, SYNC_TIME_1G of the ONU included."""

    async def body(bench):
        # Read the OLT-only offset first, straight after reset
        address = (MPCP_UNIT << 12) | SYNC_TIME_1G_OFFSET
        result = await bench.apb.access(address)
        bench.say(f"read of unit {MPCP_UNIT} offset {SYNC_TIME_1G_OFFSET:#05x}: {result}")
        bench.check(result is not None and result.error,
                    f"read of {address:#06x} (SYNC_TIME_1G, unknown in the ONU build) ended "
                    f"with {result}, PSLVERR expected")
        seen = "unknown" if result is None or result.data is None else f"{result.data:#010x}"
        bench.check(result is not None and result.data == 0,
                    f"read of {address:#06x} ended with prdata {seen}, prdata 0 expected "
                    "with an error")

        # Check other error answers of the same rule
        others = {
            "unknown word 0x12 of gep_mpcp": (MPCP_UNIT << 12) | 0x048,
            "gep_dba, absent from the ONU build": 6 << 12,
        }
        for what, other in others.items():
            result = await bench.apb.access(other)
            bench.say(f"read of {other:#06x} ({what}): {result}")
            bench.check(result is not None and result.error and result.data == 0,
                        f"read of {other:#06x} ({what}) ended with {result}, PSLVERR with "
                        "prdata 0 expected")

    await run(dut, body, watchdog_cycles=20000)

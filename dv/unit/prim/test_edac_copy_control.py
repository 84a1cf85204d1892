# ============================================================================
# test_edac_copy_control.py : SECDED RAM wrapper, upsets in all three copies
# ============================================================================

# The same bit flipped in every copy must show in the comparison of the
# copy upset test. The TMR register's own assertions stop a simulation at
# such a flip, so this test runs in a build without them.

import cocotb

from test_edac_ram import first_difference, reference_run, replay

CONTROL_FLIPS = 2

# Flips fall in the first quarter of the traffic, and a run ends this many
# cycles after its last flip
CONTROL_TAIL = 64


@cocotb.test()
async def copy_upsets_in_all_copies(dut):
    """Each bit flipped in all three copies of its register, in cycles where
    the register steers a write-back or a read, is seen."""
    ram, storage, fill, traffic, registers, reference = await reference_run(dut)
    rng = ram.rng
    seen = 0
    for index, (tmr, _, _) in enumerate(registers):
        shown = [c for c in reference["busy"][len(registers) + index] if c < len(traffic) // 4]
        assert shown, f"{tmr._path}: no cycle in which a flip must show"
        for bit in range(len(tmr.o_q)):
            flips = []
            cycles = rng.sample(shown, min(CONTROL_FLIPS, len(shown)))
            for cycle in cycles:
                for copy in range(3):
                    flips.append((cycle, getattr(tmr, f"u_copy_{copy}").q_r, 1 << bit))
            run = await replay(ram, storage, fill, traffic, flips,
                               cycles=max(cycles) + CONTROL_TAIL)
            difference = first_difference(reference, run)
            assert difference is not None, f"{tmr._path} bit {bit}: flips in all copies not seen"
            dut._log.info("%s bit %d in all copies: %s", tmr._path, bit, difference)
            seen += 1
    dut._log.info("%d register bits flipped in all copies, each seen", seen)

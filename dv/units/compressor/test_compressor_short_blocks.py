"""Block-float captures whose codes end in a short block, with the compressor's checker bound."""

import cocotb

import compression_model as model
from test_compressor import Bench, Capture

CHIP, HALF = model.CHIP_SPACING, model.HALF_SPACING

# Code lengths whose last block is one to three pairs long
SHORT_LENGTHS = {
    CHIP: [17, 18, 19, 21, 33, 35, 113],
    HALF: [17, 18, 19, 21, 25, 113],
}


def last_block_pairs(length, spacing):
    pairs = (length + 1) // 2
    block = 8 if spacing == CHIP else 4
    return pairs % block


@cocotb.test()
async def block_float_short_last_blocks(dut):
    """Codes of K = 1 to 4 ending in a block of one to three pairs, in both spacings, first back
    to back with a ready readout, where the last pair waits for the previous block's beats and
    the taps are held, then with input gaps and readout stalls, then followed by captures of
    other formats and spacings."""
    bench = Bench(dut, 71)
    await bench.start()
    rng = bench.rng
    for spacing in (CHIP, HALF):
        assert {last_block_pairs(n, spacing) for n in SHORT_LENGTHS[spacing]} == {1, 2, 3}
        for codes in range(1, 5):
            captures = [Capture(tag, model.BLOCK_FLOAT, length, codes,
                                noise_start=rng.randint(0, 10), noise_log2=rng.randint(0, 4),
                                rng=rng, spacing=spacing)
                        for tag, length in enumerate(SHORT_LENGTHS[spacing])]
            bench.stall_out, bench.idle_in = 0.0, 0.0
            bench.input_blocked = 0
            await bench.run(captures)
            dut._log.info(f"spacing {spacing}, K = {codes}: {len(captures)} captures back to "
                          f"back, input held {bench.input_blocked} cycles")
            # Codes follow each other with no gap, so the short blocks must have held the input
            assert bench.input_blocked > 0, "short last blocks never held the input"

            bench.stall_out, bench.idle_in = 0.3, 0.2
            await bench.run([Capture(tag, model.BLOCK_FLOAT, length, codes, rng=rng,
                                     spacing=spacing)
                             for tag, length in enumerate(rng.sample(SHORT_LENGTHS[spacing], 4))])

    # A short block followed by other formats, whose pairs wait for the whole group, and
    # chip-spacing blocks followed by half-chip pairs, which fill the line of lanes 2 and 3
    # while chip pairs are still ahead of them
    bench.stall_out, bench.idle_in = 0.0, 0.0
    for spacing in (CHIP, HALF):
        for follower in (model.TAP_FLOAT, model.RAW, model.BLOCK_FLOAT):
            bench.input_blocked = 0
            await bench.run([Capture(0, model.BLOCK_FLOAT, 17, 2, rng=rng, spacing=spacing),
                             Capture(1, follower, 17, 2, rng=rng, spacing=spacing),
                             Capture(2, model.BLOCK_FLOAT, 113, 1, rng=rng, spacing=CHIP),
                             Capture(3, follower, 15, 1, rng=rng, spacing=HALF)])
            assert bench.input_blocked > 0, "short last blocks never held the input"
    dut._log.info(f"{bench.received} beats, all equal to the model")

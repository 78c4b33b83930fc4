# OLT host transmit queue at the top level

import cocotb

from env.bench import BROADCAST_LLID, run
from env.downstream import Downstream
from model.gep_model import ipg

QUEUE_FRAMES = 16
HOLD_NUMERATOR = 3000
HOLD_FRAME = 60


async def write_host_frame(bench, length, llid=BROADCAST_LLID):
    """TXQ_DATA words then TXQ_SEND; returns the APB results of the words and of the send."""
    words = []
    for index in range(-(-length // 4)):
        data = bench.rng.getrandbits(32)
        words.append(await bench.apb.access(bench.regs.address("TXQ_DATA"), write=True,
                                            data=data))
    send = await bench.apb.access(bench.regs.address("TXQ_SEND"), write=True,
                                  data=(llid << 16) | length)
    return words, send


@cocotb.test()
async def test_txq_full_while_line_held(dut):
    """With the line held by a long gap, the 17th TXQ_SEND ends with PSLVERR."""

    async def body(bench):
        await bench.write("CTRL", 0, unit="dba")
        await bench.clocks(2000)
        await bench.wait_for(lambda: bench.xgmii_tx.frame is None
                             and bench.xgmii_tx.idle_words > 600, 20000, "an idle line")

        # Hold the line with the stretched gap of one short broadcast frame
        await bench.write("MAC_IPG_NUM", HOLD_NUMERATOR)
        denominator = await bench.read("MAC_IPG_DEN")
        extra = ipg.IpgStretch(HOLD_NUMERATOR, denominator).after_frame(HOLD_FRAME + 4)
        bench.xgmii_tx.clear()
        scoreboard = Downstream(bench)
        await scoreboard.send(BROADCAST_LLID, HOLD_FRAME)
        await bench.wait_for(lambda: bench.xgmii_tx.frames, 2000, "the holding frame")
        held = bench.xgmii_tx.frames[0]
        line_free = held.end_cycle + ipg.MIN_IDLE_WORDS + extra
        bench.say(f"holding frame ended at clock {held.end_cycle}, the gap of "
                  f"{ipg.MIN_IDLE_WORDS + extra} idle words lasts to clock {line_free}")

        # Queue 17 frames, the first one of 16 bytes
        lengths = [16] + [bench.rng.randint(14, 120) for _ in range(QUEUE_FRAMES)]
        results = []
        for number, length in enumerate(lengths, 1):
            words, send = await write_host_frame(bench, length)
            results.append((length, words, send))
            bench.say(f"host frame {number} of {length} bytes: TXQ_SEND {send}")
        status = await bench.read("TXQ_STATUS")
        finished = bench.cycle

        # Check that the line stayed held, so no frame could leave the queue
        later = [line.start_cycle for line in bench.xgmii_tx.frames[1:]]
        bench.check(not later and finished < line_free,
                    f"the line was not held through the writes: frames started at {later}, "
                    f"writes ended at clock {finished}, gap ends at clock {line_free}")

        # Check the answers of the writes
        for number, (length, words, send) in enumerate(results, 1):
            bad_words = [index for index, word in enumerate(words)
                         if word is None or word.error]
            bench.check(not bad_words, f"host frame {number}: TXQ_DATA words {bad_words} ended "
                                       "with PSLVERR, the queue has room for every word")
            if number <= QUEUE_FRAMES:
                bench.check(send is not None and not send.error,
                            f"host frame {number} of {length} bytes: TXQ_SEND ended with {send}, "
                            "OKAY expected")
        length, _, send = results[QUEUE_FRAMES]
        bench.check(send is not None and send.error,
                    f"TXQ_SEND of frame {QUEUE_FRAMES + 1} with {QUEUE_FRAMES} frames queued "
                    f"and none sent ended with {send}, PSLVERR expected")
        bench.check((status >> 16) & 0xFFF == 0,
                    f"TXQ_STATUS {status:#010x} after the refused send, the open frame "
                    "discarded (bits 27:16 zero) expected")

    await run(dut, body, watchdog_cycles=60000)

import os

import cocotb
from cocotb.triggers import SimTimeoutError, with_timeout

from cro_model.top_model import Features

from top_bench import CLOCK_PS, Bench
from top_traffic import Conversation

SEED = int(os.environ.get("CRO_SEED", "12345"))
CYCLES = int(os.environ.get("GLS_CYCLES", "60000"))
BUILT = Features(out_of_order_buffer=True, fragment_reassembly=True)


async def connection(bench):
    await bench.start()
    await bench.bring_up()

    conversation = Conversation(bench.rng, "gls", client_port=0, server_port=0)
    script = conversation.handshake()
    for length in (300, 1400, 64, 900):
        script.append(conversation.data(0, length))
    script += [conversation.ack(1), conversation.fin(0), conversation.fin(1), conversation.ack(0)]
    await bench.run([script])
    await bench.quiesce()

    delivered = bench.delivered_bytes(conversation, 0)
    sent = bytes(conversation.sent[0])
    if delivered != sent:
        length = None if delivered is None else len(delivered)
        bench.error(f"scanner stream of the client differs from the {len(sent)} bytes sent "
                    f"({length} bytes received)")
    await bench.finish([conversation])
    cocotb.log.info(f"one_connection: {len(sent)} bytes in order at the scanner port after "
                    f"{bench.cycle} cycles, READY {bench.ready_cycles} cycles after enable")


@cocotb.test()
async def one_connection(dut):
    bench = Bench(dut, seed=SEED, features=BUILT, name="gls")
    try:
        await with_timeout(connection(bench), CYCLES * CLOCK_PS, "ps")
    except SimTimeoutError:
        raise AssertionError(f"watchdog: still running after {CYCLES} cycles") from None

"""Both ends of each size parameter."""

import cocotb

from harness import Account, GateConfig, Instrument, Session, bring_up, build_sizes
from model import messages as msg
from traffic import Client

FILL_LIMIT = 4096


@cocotb.test()
async def size_limits(dut):
    # Use the first and last session, account and instrument of the build
    sessions, instruments, orders = build_sizes()
    last_session = sessions - 1
    last_instrument = instruments - 1
    config = GateConfig()
    config.sessions = {0: Session(account=last_session), last_session: Session(account=0)}
    config.accounts = {0: Account(), last_session: Account()}
    config.instruments = {0: Instrument(), last_instrument: Instrument()}
    for index in range(1, 9):
        config.instruments[index] = Instrument()
    tb = await bring_up(dut, config, seed=41)
    client = Client(tb, tb.rng)

    for address in (msg.REG_NUM_SESSIONS, msg.REG_NUM_INSTRUMENTS, msg.REG_NUM_ORDERS):
        await tb.read(address)

    # Orders on the edge indices and just past them
    client.send(client.new(last_session, last_instrument, msg.BUY, 100, 5))
    client.send(client.new(0, last_instrument, msg.SELL, 100, 5))
    client.send(client.new(last_session, instruments, msg.BUY, 100, 5))
    client.send(client.new(sessions, 0, msg.BUY, 100, 5), advance=False)
    await tb.drain()

    # Kill bits of the last session, and words past the last session
    words = sessions // 32
    await tb.write(msg.REG_SESSION_KILL + 4 * (words - 1), 1 << 31)
    await tb.write(msg.REG_ACCOUNT_KILL + 4 * (words - 1), 1 << 31)
    if words < msg.KILL_WORDS:
        await tb.write(msg.REG_SESSION_KILL + 4 * words, 0xFFFFFFFF)
        await tb.write(msg.REG_ACCOUNT_KILL + 4 * (msg.KILL_WORDS - 1), 0xFFFFFFFF)
    for word in (words - 1, words, msg.KILL_WORDS - 1):
        if word < msg.KILL_WORDS:
            await tb.read(msg.REG_SESSION_KILL + 4 * word)
            await tb.read(msg.REG_ACCOUNT_KILL + 4 * word)
    await tb.cycles(20)
    client.send(client.new(last_session, 0, msg.BUY, 100, 5))
    client.send(client.new(0, 1, msg.BUY, 100, 5))
    await tb.drain()
    await tb.write(msg.REG_SESSION_KILL + 4 * (words - 1), 0)
    await tb.write(msg.REG_ACCOUNT_KILL + 4 * (words - 1), 0)
    await tb.cycles(20)

    # Fill the order table, then one more order is refused as table full
    if orders <= FILL_LIMIT:
        for index in range(orders):
            session = (0, last_session)[index & 1]
            client.send(client.new(session, 1 + index % 8, msg.BUY, 100, 1))
            if index % 512 == 511:
                await tb.drain(limit=40_000)
                tb.log.info("%d orders sent by cycle %d", index + 1, tb.cycle)
        client.send(client.new(0, 1, msg.BUY, 100, 1))
        await tb.drain()
    else:
        tb.log.info("order table fill not run at %d orders", orders)

    await tb.read_state(config)
    tb.finish()

"""Malformed inbound frames."""

import cocotb

from harness import Instrument, bring_up, standard_config
from model import messages as msg
from traffic import Client


def keep_with_hole(byte):
    keep = [1] * msg.MESSAGE_BYTES
    keep[byte] = 0
    return keep


@cocotb.test()
async def malformed_frames(dut):
    config = standard_config(sessions=8, instruments=8, instrument=lambda: Instrument(low=100, high=5000))
    config.sessions[7].enabled = False
    tb = await bring_up(dut, config, seed=21)
    client = Client(tb, tb.rng)
    session = 2

    def good():
        return client.new(session, 4, msg.SELL, 1200, 30)

    def edit(**fields):
        message = good()
        for name, value in fields.items():
            setattr(message, name, value)
        return message

    def zeroed(data, byte):
        out = bytearray(data)
        out[byte] = 0
        return bytes(out)

    # Frames with one fault each, then frames with two for the reason order
    cases = [
        ("length 63", edit(length=63), None),
        ("length 0", edit(length=0), None),
        ("type 0x07", edit(type=0x07), None),
        ("feedback type on s_ord", edit(type=msg.FILL), None),
        ("version 2", edit(version=2), None),
        ("tkeep hole in beat 3", edit(), ("keep", 29)),
        ("tkeep hole in beat 5", edit(), ("keep", 44)),
        ("short frame of 5 beats", edit(), ("cut", 40)),
        ("short frame of 1 beat", edit(), ("cut", 8)),
        ("long frame of 10 beats", edit(), ("extend", 80)),
        ("side 2", edit(side=2), None),
        ("price 0", edit(price=0), None),
        ("quantity 0", edit(quantity=0), None),
        ("disabled session", edit(session=7), None),
        ("session at NUM_SESSIONS", edit(session=tb.num_sessions), None),
        ("session 0xFFFF", edit(session=0xFFFF), None),
        ("sequence ahead", edit(), ("seq", 5)),
        ("sequence behind", edit(), ("seq", -1)),
        ("length and type", edit(length=65, type=0x09), None),
        ("type and version", edit(type=0x30, version=0), None),
        ("framing and field", edit(price=0), ("cut", 48)),
        ("field and session", edit(quantity=0, session=7), None),
        ("session and sequence", edit(session=tb.num_sessions + 3), ("seq", 9)),
    ]

    for name, message, change in cases:
        message.seq = client.next_seq(message.session)
        keep = None
        if change and change[0] == "seq":
            message.seq += change[1]
        data = message.encode()
        if change and change[0] == "keep":
            data = zeroed(data, change[1])
            keep = keep_with_hole(change[1])
        elif change and change[0] == "cut":
            data = data[: change[1]]
        elif change and change[0] == "extend":
            data = data + bytes(range(change[1] - len(data)))
        tb.log.info("sending %s", name)
        tb.send_order(data, keep)

        # Follow each bad frame with a good one on the number the gate still expects
        client.send(good())
        await tb.drain()

    # A cancel with zero price and quantity is not malformed
    client.send(client.cancel(session, 999_999))
    client.send(good())
    await tb.drain()

    rejects = [msg.decode(f.data) for f in tb.epoch.outputs["m_client"]]
    tb.log.info("%d rejects, reasons %s", len(rejects), sorted({r.kind for r in rejects}))
    await tb.read_state(config)
    tb.finish()

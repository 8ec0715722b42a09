"""Latency of the corrected-word count."""

import cocotb
from cocotb.triggers import FallingEdge

from harness import TestbenchError, bring_up, standard_config
from model import messages as msg
from fault_tests import (
    AGE_QUEUE_RAM,
    CODE_BITS,
    EXPOSURE_RAM,
    FEEDBACK_SEQ_RAM,
    FREE_LIST_RAM,
    INBOUND_SEQ_RAM,
    ORDER_DATA_RAM,
    THROTTLE_RAM,
    Backdoor,
    active_bank,
    counter_address,
    egress_seq_ram,
    key_ram,
    plant,
    position_ram,
    reference_ram,
)

# Cycles from a rewrite or a busy clear to the first CNT_ECC_SINGLE read that must show the count
COUNT_BOUND = 32

COUNT_ADDRESS = counter_address("CNT_ECC_SINGLE")

# Longest wait for a scrubber at the minimum sizes, with margin
SCRUB_LIMIT = 100_000


class Expected:
    """One planted word: the cycle after which its count may show and the anchor it must show by."""

    def __init__(self, label, earliest):
        self.label = label
        self.earliest = earliest
        self.anchor = None
        self.anchor_name = None


async def poll_count(tb, cycles=None, until=None):
    """Read CNT_ECC_SINGLE back to back for some cycles, or until a task is done."""
    end = None if cycles is None else tb.cycle + cycles
    while True:
        if end is not None and tb.cycle >= end:
            return
        if until is not None and until.done():
            return
        await tb.read(COUNT_ADDRESS)


def count_reads(tb):
    """(setup cycle, value) of every read of CNT_ECC_SINGLE so far."""
    return [(record.cycle - 1, record.data) for record in tb.epoch.apb
            if not record.write and record.addr & 0xFFFC == COUNT_ADDRESS]


def last_record(tb, address):
    for record in reversed(tb.epoch.apb):
        if record.addr & 0xFFFC == address:
            return record
    raise TestbenchError(f"no APB transfer to 0x{address:04x} recorded")


async def wait_rewrite(tb, backdoor, planted, limit):
    """First cycle in which the planted word holds its corrected code word."""
    start = tb.cycle
    while True:
        await FallingEdge(tb.dut.clk)
        if backdoor.peek(planted.path, planted.address, planted.column) == planted.original:
            return tb.cycle
        if tb.cycle - start > limit:
            raise AssertionError(f"{planted.label} not rewritten within {limit} cycles")


def check_window(base, expected, reads):
    """Check every read against the counts that must and may have landed by its setup cycle."""
    errors = []
    for setup, value in reads:
        rise = (value - base) & msg.MASK32
        must = [item for item in expected if item.anchor is not None and setup >= item.anchor + COUNT_BOUND]
        may = [item for item in expected if setup > item.earliest]
        if rise < len(must):
            late = [item.label for item in must][rise:]
            errors.append(f"read set up in cycle {setup}: CNT_ECC_SINGLE rose by {rise}, "
                          f"but {', '.join(late)} should show by now")
        if rise > len(may):
            errors.append(f"read set up in cycle {setup}: CNT_ECC_SINGLE rose by {rise}, "
                          f"only {len(may)} planted words could have been read")
    return errors


def first_showing(base, reads, rank):
    """Setup cycle of the first read that shows at least rank counts above base."""
    for setup, value in reads:
        if (value - base) & msg.MASK32 >= rank:
            return setup
    return None


# Host-read cases: (label, table, TBL_INDEX, RAM path, word address, code word)
def host_cases(bank):
    session, instrument, account = 5, 7, 3
    return [
        ("session", msg.TBL_SESSION, session, *reference_ram("session", bank, session), 1),
        ("instrument", msg.TBL_INSTRUMENT, instrument, *reference_ram("instrument", bank, instrument), 3),
        ("account", msg.TBL_ACCOUNT, account, *reference_ram("account", bank, account), 7),
        ("exposure", msg.TBL_EXPOSURE, account, EXPOSURE_RAM, account, 2),
        ("inbound sequence", msg.TBL_INBOUND_SEQ, session, INBOUND_SEQ_RAM, session, 0),
        ("feedback sequence", msg.TBL_FEEDBACK_SEQ, session, FEEDBACK_SEQ_RAM, session, 0),
        ("throttle", msg.TBL_THROTTLE, session, THROTTLE_RAM, session, 1),
        ("exchange sequence", msg.TBL_EXCHANGE_SEQ, session, egress_seq_ram(0), session, 0),
        ("client sequence", msg.TBL_CLIENT_SEQ, session, egress_seq_ram(1), session, 0),
    ]


# Scrubbed tables: (label, RAM path, word address, code word)
def scrub_cases(backdoor):
    cases = []
    for bank in (0, 1):
        ways = backdoor.columns(position_ram(bank)) // 7
        cases.append((f"position bank {bank}", position_ram(bank), 3, 7 * (ways - 1) + 2))
    for bank in range(4):
        ways = backdoor.columns(key_ram(bank)) // 2
        cases.append((f"order key bank {bank}", key_ram(bank), 9, 2 * (ways - 1)))
    cases.append(("order data", ORDER_DATA_RAM, 17, 4))
    # Entries that the slow scrubbers reach soon after the host reads
    cases.append(("free-slot list", FREE_LIST_RAM, 200, 0))
    cases.append(("age queue", AGE_QUEUE_RAM, 200, 0))
    return cases


@cocotb.test()
async def ecc_count_latency(dut):
    config = standard_config(sessions=8, instruments=8)
    tb = await bring_up(dut, config, seed=91, watchdog_cycles=400_000)
    backdoor = Backdoor(dut)
    bank = await active_bank(tb)
    base = await tb.read(COUNT_ADDRESS)
    start = tb.cycle
    expected = []

    # Plant one error per table and read it back through the host port
    for label, table, index, path, address, column in host_cases(bank):
        planted = await plant(tb, backdoor, label, path, address, column, [tb.rng.randrange(CODE_BITS)])
        watch = cocotb.start_soon(wait_rewrite(tb, backdoor, planted, SCRUB_LIMIT))

        # Start the host read and note its TBL_CMD write
        await tb.set_window(index, 0)
        await tb.write(msg.REG_TBL_CMD, msg.table_command(msg.OP_READ, table, 1))
        await tb.cycles(1)
        written = last_record(tb, msg.REG_TBL_CMD).cycle
        if written <= planted.cycle:
            raise TestbenchError(f"{label}: no TBL_CMD write recorded after the plant")
        item = Expected(f"{label} host read", written)
        expected.append(item)

        # Take the earlier of the rewrite and the busy clear as the anchor
        status = await tb.wait_idle()
        if status != msg.STATUS_OK:
            raise AssertionError(f"host read of {label} entry {index} ended with status {status}")
        idle = last_record(tb, msg.REG_TBL_STATUS).cycle - 1
        await poll_count(tb, until=watch)
        rewrite = await watch
        item.anchor = min(idle, rewrite)
        item.anchor_name = "rewrite" if rewrite <= idle else "busy clear"
        tb.log.info("%s: TBL_CMD written in cycle %d, rewritten in cycle %d, busy clear seen by cycle %d",
                    label, written, rewrite, idle)
        await poll_count(tb, cycles=COUNT_BOUND + 8)

    # Plant one error in every scrubbed table at once and wait for each rewrite
    watches = []
    for label, path, address, column in scrub_cases(backdoor):
        planted = await plant(tb, backdoor, label, path, address, column, [tb.rng.randrange(CODE_BITS)])
        item = Expected(f"{label} scrub", planted.cycle)
        item.anchor_name = "rewrite"
        expected.append(item)
        watches.append((item, cocotb.start_soon(wait_rewrite(tb, backdoor, planted, SCRUB_LIMIT))))
    for item, watch in watches:
        await poll_count(tb, until=watch)
        item.anchor = await watch
        tb.log.info("%s: planted in cycle %d, rewritten in cycle %d", item.label, item.earliest, item.anchor)
    await poll_count(tb, cycles=COUNT_BOUND + 8)

    # Check every read of the counter against the planted words
    reads = [(setup, value) for setup, value in count_reads(tb) if setup > start]
    tb.log.info("%d reads of CNT_ECC_SINGLE, %d planted words", len(reads), len(expected))

    # Report each count against its anchor
    for rank, item in enumerate(sorted(expected, key=lambda item: item.anchor), start=1):
        shown = first_showing(base, reads, rank)
        tb.log.info("%-28s %-10s %7d, count %2d first shown at setup %s (%+d)", item.label, item.anchor_name,
                    item.anchor, rank, shown, (shown or item.anchor) - item.anchor)


    errors = check_window(base, expected, reads) + list(tb.errors)
    final = (reads[-1][1] - base) & msg.MASK32 if reads else 0
    if final != len(expected):
        errors.append(f"CNT_ECC_SINGLE rose by {final} for {len(expected)} corrected words")
    tb.watchdog_task.cancel()
    if errors:
        raise AssertionError(f"{len(errors)} errors, first: {errors[0]}")

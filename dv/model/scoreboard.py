"""Scoreboard of the risk gate."""

import heapq
from dataclasses import dataclass, field
from functools import cached_property

from . import messages as msg
from .ptr_model import PENDING_CANCEL, PENDING_NONE, REFERENCE_MASKS, PtrModel

APB_EVENT = 0
ARRIVE_EVENT = 1
FEEDBACK_ARRIVE_EVENT = 2
ORDER_OP_EVENT = 3
FEEDBACK_OP_EVENT = 4
GENERATED_EVENT = 5
READ_EVENT = 6
FEEDBACK_MATCH_EVENT = 7

TYPE_NAMES = {msg.NEW: "new", msg.CANCEL: "cancel", msg.REPLACE: "replace"}

# Generated cancels that can wait between a walker visit and its admission: the
# eight-entry generated-cancel queue and three marks in flight, with margin
GENERATED_BACKLOG = 16

# Cycles after the last order or feedback frame before counters are settled
QUIET_ORDER_CYCLES = 40
QUIET_FEEDBACK_CYCLES = 24


@dataclass(eq=False)
class PortFrame:
    """One frame seen at a stream port: (data, keep, last, cycle) per beat.

    The derived properties are cached, so read them only once the frame is complete.
    """

    stream: str
    beats: list = field(default_factory=list)
    position: int = 0

    @property
    def first(self):
        return self.beats[0][3]

    @property
    def last(self):
        return self.beats[-1][3]

    @property
    def beat_count(self):
        return len(self.beats)

    @property
    def keeps(self):
        return [beat[1] for beat in self.beats]

    @cached_property
    def data(self):
        raw = b"".join(beat[0].to_bytes(msg.BEAT_BYTES, "little") for beat in self.beats[: msg.BEATS])
        return raw.ljust(msg.MESSAGE_BYTES, b"\0")

    @cached_property
    def gapped(self):
        timely = min(self.beat_count, msg.BEATS)
        return any(self.beats[i][3] != self.first + i for i in range(1, timely))

    @cached_property
    def generated(self):
        data = self.data
        return bool(data[6] & msg.FLAG_GENERATED) and data[2] in (msg.CANCEL, msg.CANCEL_NOTICE)


@dataclass
class ApbRecord:
    cycle: int
    write: bool
    addr: int
    data: int
    slverr: bool


@dataclass
class Epoch:
    """Everything seen at the ports between two resets."""

    number: int
    orders: list = field(default_factory=list)
    feedback: list = field(default_factory=list)
    outputs: dict = field(default_factory=lambda: {"m_exch": [], "m_client": []})
    ready: dict = field(default_factory=lambda: {"m_exch": bytearray(), "m_client": bytearray()})
    apb: list = field(default_factory=list)
    end_cycle: int = 0
    ended_by_reset: bool = False


class Scoreboard:
    """Replays one epoch through the model and checks every outcome and register read."""

    def __init__(self, epoch, num_sessions, num_instruments, num_orders, log):
        self.checked = {}
        self.epoch = epoch
        self.log = log
        self.model = PtrModel(num_sessions, num_instruments, num_orders, log)
        self.num_sessions = num_sessions
        self.num_instruments = num_instruments
        self.num_orders = num_orders
        self.events = []
        self.event_count = 0
        self.now = 0
        self.pointer = {"m_exch": 0, "m_client": 0}
        self.table_reaching = set()
        self.arrival = {}
        self.latencies = []
        self.ready_latencies = []
        self.late_reject_new = []
        self.lost = 0
        self.reason_counts = {}
        self.either = 0
        self.header_style = None
        self.generated_seen = {"m_exch": set(), "m_client": set()}
        self.last_admission = None

        self.tbl_index = None
        self.tbl_key = None
        self.tbl_data = [0] * 8
        self.tbl_known = [False] * 8
        self.tbl_mask = [msg.MASK32] * 8
        self.tbl_status = None
        self.tbl_zero_ok = False
        self.irq_enable = 0
        self.last_swap = None
        self.last_control_write = None
        self.init_seen = False
        self.command_done = {}

    # Event queue

    def push(self, cycle, kind, payload):
        heapq.heappush(self.events, (cycle, kind, self.event_count, payload))
        self.event_count += 1

    def error(self, text, cycle=None):
        self.model.error(text, cycle if cycle is not None else self.now)

    def run(self):
        epoch = self.epoch
        self.find_command_completions()

        self.model.kill_history(self.kill_writes())
        for record in epoch.apb:
            cycle = record.cycle
            if record.write and record.addr == msg.REG_RECOVER_CMD:
                # Take recovery ahead of the orders whose c15 it may reach
                cycle -= 3
            self.push(cycle, READ_EVENT if not record.write else APB_EVENT, record)
        previous = None
        for frame in epoch.orders:
            c0 = frame.first
            if frame.gapped:
                c0 = frame.last + 1 + ((frame.last + 1) & 1)
                if previous is not None:
                    c0 = max(c0, previous + 8)
                self.model.note(
                    f"frame with c0 {frame.first} had a tvalid gap, last beat {frame.last}; "
                    f"its re-admission is taken as cycle {c0} or later"
                )
            previous = c0
            self.push(c0, ARRIVE_EVENT, (frame, c0))
        for frame in epoch.feedback:
            self.push(frame.last + 1, FEEDBACK_ARRIVE_EVENT, frame)
        for stream in ("m_exch", "m_client"):
            for frame in epoch.outputs[stream]:
                if frame.generated:
                    self.push(frame.first - 12, GENERATED_EVENT, (stream, frame))

        while self.events:
            cycle, kind, _, payload = heapq.heappop(self.events)
            self.now = cycle
            if kind == APB_EVENT:
                self.apb_write(payload)
            elif kind == READ_EVENT:
                self.apb_read(payload)
            elif kind == ARRIVE_EVENT:
                self.arrive(*payload)
            elif kind == FEEDBACK_ARRIVE_EVENT:
                self.feedback_arrive(payload)
            elif kind == ORDER_OP_EVENT:
                self.order_op(*payload)
            elif kind == FEEDBACK_OP_EVENT:
                self.checked[id(payload)] = self.model.feedback(payload, payload.first, payload.last, cycle)
                self.model.prune_releases(cycle)
            elif kind == FEEDBACK_MATCH_EVENT:
                checked = self.checked.pop(id(payload))
                if checked is not None:
                    self.model.feedback_match(checked, payload.last, cycle)
            elif kind == GENERATED_EVENT:
                stream, frame = payload
                self.consume_generated(stream, frame)

        self.finish()
        return self.model.report_errors()

    # Inbound messages

    def arrive(self, frame, c0):
        reason = self.model.arrive(frame, c0)
        reaches = reason is None
        if reaches:
            self.table_reaching.add(c0 + 12)
        self.arrival[id(frame)] = reason
        if not frame.gapped and c0 & 1:
            self.error(f"s_ord first beat accepted in odd cycle {c0}")
        if not frame.gapped and self.last_admission is not None and c0 - self.last_admission < 8:
            self.error(f"s_ord first beats in cycles {self.last_admission} and {c0}, less than 8 apart")
        self.last_admission = c0
        self.push(c0 + 12, ORDER_OP_EVENT, (frame, c0))

    def feedback_arrive(self, frame):
        # The increase takes the first free read cycle after the last beat and
        # the match, which needs its key lookup first, the first at fL + 3.
        for event, offset in ((FEEDBACK_OP_EVENT, 1), (FEEDBACK_MATCH_EVENT, 3)):
            cycle = frame.last + offset
            cycle += cycle & 1
            while cycle in self.table_reaching:
                cycle += 2
            self.push(cycle, event, frame)
        if frame.first & 1:
            self.error(f"s_fb first beat accepted in odd cycle {frame.first}")

    def heads(self):
        """The next frame on each stream that is not a generated cancel or notice."""
        result = {}
        for stream in ("m_exch", "m_client"):
            frames = self.epoch.outputs[stream]
            index = self.pointer[stream]
            while index < len(frames) and frames[index].generated:
                index += 1
            result[stream] = frames[index] if index < len(frames) else None
        return result

    def take(self, stream, frame):
        """Consume one outcome, and every generated frame that left before it."""
        frames = self.epoch.outputs[stream]
        while frames[self.pointer[stream]] is not frame:
            self.consume_generated(stream, frames[self.pointer[stream]])
        self.pointer[stream] += 1

    def order_op(self, frame, c0):
        model = self.model
        data = frame.data
        message = msg.decode(data)
        format_reason = self.arrival[id(frame)]
        bank = model.reference.bank_at(c0)
        if format_reason is not None:
            reasons = [format_reason]
        else:
            reasons = model.check_order(message, c0, bank)

        heads = self.heads()
        exch = heads["m_exch"]
        client = heads["m_client"]
        forward_exact = exch is not None and exch.data[0:8] == data[0:8] and exch.data[12:] == data[12:]
        reject_exact = client is not None and self.is_reject_of(client.data, data)
        forward_loose = exch is not None and exch.data[2] == data[2] and exch.data[4:6] == data[4:6] \
            and exch.data[12:16] == data[12:16]
        reject_loose = client is not None and client.data[2] == msg.REJECT and client.data[4:6] == data[4:6] \
            and client.data[24:28] == data[8:12]

        observed = "missing"
        if forward_exact and reject_exact:
            if None in reasons and client.data[21] not in reasons:
                observed = "forward"
            elif None not in reasons:
                observed = "reject"
            else:
                observed = "forward" if exch.first <= client.first else "reject"
        elif forward_exact:
            observed = "forward"
        elif reject_exact:
            observed = "reject"
        elif forward_loose:
            observed = "forward"
        elif reject_loose:
            observed = "reject"

        type_name = TYPE_NAMES.get(message.type, f"type 0x{message.type:02x}")
        label = f"{type_name} session {message.session} seq {message.seq} order {message.clord} c0 {c0}"
        expected_names = ", ".join(msg.reason_name(r) for r in reasons)

        if observed == "missing":
            if self.epoch.ended_by_reset and c0 + 24 >= self.epoch.end_cycle - 48:
                self.lost += 1
                model.note(f"{label}: no outcome before reset (lost in flight)")
                return
            self.error(f"{label}: no outcome seen, expected {expected_names}")
            chosen = reasons[0]
        elif observed == "forward":
            chosen = None
            output = exch
            self.take("m_exch", exch)
            exch.c0 = c0
        else:
            output = client
            chosen = client.data[21]
            self.take("m_client", client)
            client.c0 = c0

        if observed != "missing":
            if chosen not in reasons:
                late = (
                    chosen == msg.REJECT_NEW
                    and message.type in (msg.NEW, msg.REPLACE)
                    and all(r is None or r > msg.REJECT_NEW for r in reasons)
                )
                if late:
                    self.late_reject_new.append((label, c0, bank.session(message.session).account))
                else:
                    self.error(f"{label}: expected {expected_names}, design gave {msg.reason_name(chosen)}")
                    chosen = reasons[0]
            elif len(reasons) > 1:
                self.either += 1
                model.note(f"{label}: either of {expected_names} is allowed, design gave {msg.reason_name(chosen)}")
            self.check_output(label, data, observed, output, message, c0, frame, bank)

        # Apply the outcome
        self.reason_counts[chosen] = self.reason_counts.get(chosen, 0) + 1
        account = bank.session(message.session).account
        if chosen is None:
            model.counters["CNT_FORWARDED"] += 1
            if observed == "missing":
                model.stamp(msg.TBL_EXCHANGE_SEQ, message.session, account, c0 - 1, c0 + 40)
            model.commit(message, c0, bank)
        else:
            model.counters["CNT_REJECTED"] += 1
            if observed == "missing" and message.session < self.num_sessions:
                model.stamp(msg.TBL_CLIENT_SEQ, message.session, account, c0 - 1, c0 + 40)

    def is_reject_of(self, out, data):
        return (
            out[2] == msg.REJECT
            and out[4:6] == data[4:6]
            and out[12:21] == data[12:21]
            and out[22] == data[2]
            and out[24:28] == data[8:12]
            and out[32:64] == data[32:64]
        )

    def check_output(self, label, data, observed, output, message, c0, frame, bank):
        model = self.model
        account = bank.session(message.session).account
        # The outbound entry is read at the latest as the first beat leaves
        window = (c0 - 1, output.first + 16)
        if observed == "forward":
            seq = model.stamp(msg.TBL_EXCHANGE_SEQ, message.session, account, *window)
            expected = msg.forward_bytes(data, seq)
            stream = "m_exch"
        else:
            if message.session < self.num_sessions:
                seq = model.stamp(msg.TBL_CLIENT_SEQ, message.session, account, *window)
            else:
                seq = 0
            expected = msg.reject_bytes(data, output.data[21], seq)
            stream = "m_client"
        if output.data != expected:
            diffs = [i for i in range(msg.MESSAGE_BYTES) if output.data[i] != expected[i]]
            self.error(
                f"{label}: {stream} bytes {diffs[:8]} differ, "
                f"expected {expected.hex()} got {output.data.hex()}"
            )
        self.check_beats(label, stream, output)
        self.check_latency(label, stream, output, c0, frame)

    def check_beats(self, label, stream, output):
        if output.beat_count != msg.BEATS or any(k != msg.FULL_KEEP for k in output.keeps):
            self.error(f"{label}: {stream} frame has {output.beat_count} beats, tkeep {output.keeps}")
        if any(beat[2] for beat in output.beats[:-1]) or not output.beats[-1][2]:
            self.error(f"{label}: {stream} tlast not on beat 7 only")
        ready = self.epoch.ready[stream]
        if all(ready[output.first : output.first + msg.BEATS]) and output.last != output.first + msg.BEATS - 1:
            self.error(f"{label}: {stream} beats not consecutive with tready high ({output.first}..{output.last})")

    def check_latency(self, label, stream, output, c0, frame):
        ready = self.epoch.ready[stream]
        frames = self.epoch.outputs[stream]
        position = output.position
        previous_last = frames[position - 1].last if position else -1
        first = output.first
        latency = first - c0
        self.latencies.append(latency)

        if frame.gapped:
            if first < c0 + 24:
                self.error(f"{label}: gapped frame left at {first}, before {c0 + 24}")
            elif all(ready[c0:first]) and first > c0 + 24 + 16:
                self.error(f"{label}: gapped frame left at {first}, more than 16 cycles after {c0 + 24}")
            else:
                self.model.note(f"{label}: gapped frame re-admitted at cycle {first - 24}")
            return

        if first < c0 + 24:
            self.error(f"{label}: {stream} first beat at {first}, {latency} cycles after c0")
            return
        if all(ready[c0:first]):
            self.ready_latencies.append(latency)
            if first != c0 + 24:
                self.error(f"{label}: {stream} first beat at c{latency} with tready high since c0")
        earliest = max(c0 + 24, previous_last + 1)
        if first > earliest and all(ready[earliest:first]):
            self.error(f"{label}: {stream} first beat at {first}, could have left at {earliest} with tready high")

    # Generated cancels

    def consume_generated(self, stream, frame):
        """Check one generated cancel or cancel notice at the head of its stream."""
        if id(frame) in self.generated_seen[stream]:
            return
        frames = self.epoch.outputs[stream]
        if frames[self.pointer[stream]] is not frame:
            return
        self.generated_seen[stream].add(id(frame))
        self.pointer[stream] += 1
        model = self.model
        message = msg.decode(frame.data)
        label = f"generated {stream} session {message.session} order {message.clord} at {frame.first}"
        mass = model.mass_cancel
        if mass is None:
            self.error(f"{label}: no mass cancel was started", frame.first)
            return
        key = (message.session, message.clord)
        order = model.orders.get(key)
        if order is not None and model.in_mass_cancel(order):
            names = (order.session, order.clord, order.instrument, order.side)
            scopes = self.notice_scopes(order, stream, frame)
        elif stream == "m_client" and key in mass["cancelled"]:
            names, scopes = mass["cancelled"][key]
        else:
            self.error(f"{label}: names no open order of the mass cancel scope", frame.first)
            return
        self.check_beats(label, stream, frame)

        # Compare with both readings of the header bytes
        table = msg.TBL_EXCHANGE_SEQ if stream == "m_exch" else msg.TBL_CLIENT_SEQ
        # A generated cancel reads no session entry and takes its order's account
        if order is not None:
            account = order.account
        else:
            account = model.reference.active().session(message.session).account
        seq = model.stamp(table, message.session, account, frame.first - 24, frame.first + 16)
        if stream == "m_exch":
            candidates = {style: msg.generated_cancel_bytes(*names, seq, header)
                          for style, header in (("with header", True), ("all zero", False))}
        else:
            candidates = {}
            for style, header in (("with header", True), ("all zero", False)):
                for scope in sorted(scopes):
                    data = msg.cancel_notice_bytes(*names, scope, seq, header)
                    if style not in candidates or data == frame.data:
                        candidates[style] = data
            if len(scopes) > 1 and frame.data[21] != min(scopes):
                model.note(f"{label}: scope byte {frame.data[21]}, from a walker visit before the narrower "
                           f"scope was requested (allowed {sorted(scopes)})")
        style = next((name for name, data in candidates.items() if data == frame.data), None)
        if style is None:
            self.error(f"{label}: expected {candidates['with header'].hex()} got {frame.data.hex()}", frame.first)
        elif self.header_style is None:
            self.header_style = style
            model.note(f"generated frames carry length and version {style}; either reading is allowed")
        elif style != self.header_style:
            self.error(f"{label}: header bytes {style}, earlier generated frames {self.header_style}", frame.first)

        # Mark the order pending cancel once its cancel has left
        if stream == "m_exch":
            if key in mass["cancelled"]:
                self.error(f"{label}: second generated cancel for the order", frame.first)
            mass["cancelled"][key] = (names, scopes)
            model.counters["CNT_GEN_CANCEL"] += 1
            if order.pending != PENDING_NONE or order.closed:
                self.error(f"{label}: order had a request pending", frame.first)
            order.pending = PENDING_CANCEL
        else:
            mass["notices"].add(key)

    def notice_scopes(self, order, stream, frame):
        """Scope bytes a notice may carry: the narrowest scope pending at some cycle the walker may have visited.

        The visit comes before the admission of the generated cancel, which is at the latest 24 cycles
        before its first beat, and after the admission of the generated cancel GENERATED_BACKLOG places
        earlier on the stream, which is later than the c0 of the outcome before that one.
        """
        model = self.model
        since = model.mass_cancel["since"]
        covering = [key for key in since if key in model.mass_cancel["requests"] and model.covers(order, *key)]
        latest = frame.first - 24
        earliest = self.visit_bound(stream, frame)
        points = {earliest, latest} | {since[key] + 1 for key in covering if earliest <= since[key] + 1 <= latest}
        scopes = set()
        for cycle in points:
            pending = [key[0] for key in covering if since[key] + 1 <= cycle]
            if pending:
                scopes.add(min(pending))
        return scopes or {model.notice_scope(order)}

    def visit_bound(self, stream, frame):
        generated = [f for f in self.epoch.outputs[stream] if f.generated]
        position = generated.index(frame)
        if position < GENERATED_BACKLOG:
            return 0
        earlier = generated[position - GENERATED_BACKLOG]
        bound = 0
        for output in self.epoch.outputs[stream][: earlier.position]:
            if not output.generated and getattr(output, "c0", None) is not None:
                bound = output.c0 + 8
        return bound

    # Host registers

    def find_command_completions(self):
        """Cycle of the first not-busy TBL_STATUS read after each command write."""
        pending = []
        for record in self.epoch.apb:
            commands = (msg.REG_TBL_CMD, msg.REG_RECOVER_CMD, msg.REG_SESSION_RESET)
            if record.write and record.addr in commands and not record.slverr:
                pending.append(record.cycle)
            elif not record.write and record.addr == msg.REG_TBL_STATUS and not record.data & 1:
                for cycle in pending:
                    self.command_done[cycle] = record.cycle
                pending = []
        for cycle in pending:
            self.command_done[cycle] = None

    def kill_writes(self):
        writes = []
        for record in self.epoch.apb:
            if not record.write or record.slverr:
                continue
            addr = record.addr
            if addr == msg.REG_CONTROL:
                writes.append((record.cycle, "control", 0, record.data))
            elif addr == msg.REG_MC_CMD:
                writes.append((record.cycle, "mass cancel", 0, record.data))
            elif msg.REG_SESSION_KILL <= addr < msg.REG_SESSION_KILL + 4 * msg.KILL_WORDS:
                writes.append((record.cycle, "session", (addr - msg.REG_SESSION_KILL) // 4, record.data))
            elif msg.REG_ACCOUNT_KILL <= addr < msg.REG_ACCOUNT_KILL + 4 * msg.KILL_WORDS:
                writes.append((record.cycle, "account", (addr - msg.REG_ACCOUNT_KILL) // 4, record.data))
        return writes

    def quiet(self, cycle):
        for frame in self.epoch.orders:
            if cycle - QUIET_ORDER_CYCLES <= frame.first <= cycle:
                return False
        for frame in self.epoch.feedback:
            if cycle - QUIET_FEEDBACK_CYCLES <= frame.last <= cycle:
                return False
        return True

    def apb_write(self, record):
        model = self.model
        addr = record.addr
        value = record.data
        cycle = record.cycle
        if record.slverr:
            model.note(f"APB write 0x{addr:04x} at cycle {cycle} got pslverr and is ignored")
            if addr == msg.REG_MC_CMD and not model.mass_cancel_malformed(value):
                self.error(f"MC_CMD 0x{value:08x} at cycle {cycle} got pslverr, but it is well formed")
            return
        if addr == msg.REG_CONTROL:
            model.control = value & 1
            self.last_control_write = cycle
        elif addr == msg.REG_IRQ_ENABLE:
            self.irq_enable = value & 0x1F
        elif addr == msg.REG_AGE_TIMEOUT:
            model.age_timeout = value
            if value:
                self.error(f"AGE_TIMEOUT set to {value} at cycle {cycle}; the age check is not modelled")
        elif addr == msg.REG_TBL_INDEX:
            self.tbl_index = value
        elif addr == msg.REG_TBL_KEY:
            self.tbl_key = value
        elif msg.REG_TBL_DATA <= addr < msg.REG_TBL_DATA + 32:
            word = (addr - msg.REG_TBL_DATA) // 4
            self.tbl_data[word] = value
            self.tbl_known[word] = True
            self.tbl_mask[word] = msg.MASK32
        elif addr == msg.REG_TBL_CMD:
            self.table_command(value, cycle)
        elif addr == msg.REG_MC_CMD:
            if model.mass_cancel_malformed(value):
                self.error(f"malformed MC_CMD 0x{value:08x} at cycle {cycle} was accepted")
            model.start_mass_cancel(value, cycle)
        elif addr == msg.REG_RECOVER_CMD:
            model.recover(value, cycle, self.command_done.get(cycle) or cycle + 64)
        elif addr == msg.REG_SESSION_RESET:
            if not self.quiet(cycle + QUIET_ORDER_CYCLES):
                model.note(f"session reset at cycle {cycle} with traffic in flight; taken as applied at {cycle}")
            model.reset_session(value & 0xFFFF)
        elif addr == msg.REG_ERRLOG_POP:
            model.errlog_held = max(model.errlog_held - 1, 0)
        elif msg.REG_SESSION_KILL <= addr < msg.REG_SESSION_KILL + 4 * msg.KILL_WORDS:
            model.write_kill_word("session", (addr - msg.REG_SESSION_KILL) // 4, value)
        elif msg.REG_ACCOUNT_KILL <= addr < msg.REG_ACCOUNT_KILL + 4 * msg.KILL_WORDS:
            model.write_kill_word("account", (addr - msg.REG_ACCOUNT_KILL) // 4, value)

    def table_command(self, value, cycle):
        model = self.model
        op = value & 0xF
        table = value >> 8 & 0xF
        bank = value >> 16 & 1
        live = table not in msg.REFERENCE_TABLES and op in (msg.OP_READ, msg.OP_WRITE, msg.OP_SNAPSHOT, msg.OP_RESTORE)
        if live and not self.quiet(cycle):
            self.error(f"table command 0x{value:x} at cycle {cycle} with traffic in flight; issue it when quiet")
        index = (self.tbl_index or 0) & 0xFFFF
        key = (self.tbl_key or 0) & 0xFFFF
        status, words = model.table_command(op, table, bank, index, key, list(self.tbl_data), cycle)
        self.tbl_status = status
        self.tbl_zero_ok = False
        if op == msg.OP_SWAP:
            self.last_swap = cycle
        if op in (msg.OP_READ, msg.OP_SNAPSHOT):
            if op == msg.OP_READ and status in (msg.STATUS_BAD_COMMAND, msg.STATUS_BAD_INDEX):
                self.tbl_data = [0] * 8
                self.tbl_known = [True] * 8
                self.tbl_mask = [msg.MASK32] * 8
            elif words is None:
                self.tbl_known = [False] * 8
                if status == msg.STATUS_NOT_FOUND:
                    self.tbl_zero_ok = True
            else:
                self.tbl_data = list(words)
                self.tbl_known = [True] * 8
                if table in msg.REFERENCE_TABLES:
                    self.tbl_mask = list(REFERENCE_MASKS[table])
                elif table == msg.TBL_POSITION:
                    self.tbl_mask = [msg.MASK32] * 6 + [0, 0]
                elif table in (msg.TBL_INBOUND_SEQ, msg.TBL_FEEDBACK_SEQ, msg.TBL_EXCHANGE_SEQ, msg.TBL_CLIENT_SEQ):
                    self.tbl_mask = [msg.MASK32] + [0] * 7
                elif table == msg.TBL_THROTTLE:
                    self.tbl_mask = [msg.MASK32] * 2 + [0] * 6
                elif table == msg.TBL_ORDER:
                    self.tbl_mask = model.order_words(index)[1]
                else:
                    self.tbl_mask = [msg.MASK32] * 8

    def apb_read(self, record):
        model = self.model
        addr = record.addr
        value = record.data
        cycle = record.cycle
        where = f"APB read 0x{addr:04x} at cycle {cycle}"

        def expect(expected, mask=msg.MASK32):
            if (value ^ expected) & mask:
                self.error(f"{where}: expected 0x{expected & mask:08x} (mask 0x{mask:08x}), read 0x{value:08x}")

        if addr == msg.REG_ID:
            expect(msg.ID_VALUE)
        elif addr == msg.REG_NUM_SESSIONS:
            expect(self.num_sessions)
        elif addr == msg.REG_NUM_INSTRUMENTS:
            expect(self.num_instruments)
        elif addr == msg.REG_NUM_ORDERS:
            expect(self.num_orders)
        elif addr == msg.REG_STATUS:
            if value & msg.STATUS_INIT_DONE:
                self.init_seen = True
            elif self.init_seen:
                self.error(f"{where}: init done bit cleared again")
            if self.last_swap is None or cycle > self.last_swap + 2:
                expect((model.reference.swaps & 1) << 1, msg.STATUS_ACTIVE_BANK)
            if self.last_control_write is None or cycle > self.last_control_write + 2:
                if model.mass_cancel is None:
                    expect(model.control << 4, msg.STATUS_GLOBAL_KILL)
            states = model.reject_new_global.possible(cycle)
            if len(states) == 1:
                expect(int(states[0]) << 3, msg.STATUS_GLOBAL_REJECT_NEW)
            self.check_mass_cancel_status(cycle, value >> 5 & 1, where, kinds=False)
        elif addr == msg.REG_CONTROL:
            expect(model.control, 1)
        elif addr == msg.REG_IRQ_ENABLE:
            expect(self.irq_enable, 0x1F)
        elif addr == msg.REG_AGE_TIMEOUT:
            expect(model.age_timeout)
        elif addr == msg.REG_CYCLE_LO:
            if abs(value - cycle) > 4:
                self.error(f"{where}: CYCLE_LO reads {value}, testbench cycle is {cycle}")
        elif addr == msg.REG_TBL_INDEX:
            if self.tbl_index is not None:
                expect(self.tbl_index, 0xFFFF)
        elif addr == msg.REG_TBL_KEY:
            if self.tbl_key is not None:
                expect(self.tbl_key, 0xFFFF)
        elif addr == msg.REG_TBL_STATUS:
            if not value & 1 and self.tbl_status is not None:
                status = value >> 4 & 0xF
                if status != self.tbl_status:
                    if self.tbl_zero_ok and status == msg.STATUS_OK:
                        model.note(f"{where}: position entry with all-zero quantities read as present")
                        self.tbl_data = [0] * 8
                        self.tbl_known = [True] * 6 + [False] * 2
                        self.tbl_mask = [msg.MASK32] * 8
                    else:
                        self.error(f"{where}: command status {status}, expected {self.tbl_status}")
        elif msg.REG_TBL_DATA <= addr < msg.REG_TBL_DATA + 32:
            word = (addr - msg.REG_TBL_DATA) // 4
            if self.tbl_known[word]:
                expect(self.tbl_data[word], self.tbl_mask[word])
        elif addr == msg.REG_RECOVER_STATUS:
            expect(model.refused_at(cycle), 1)
        elif msg.REG_SESSION_KILL <= addr < msg.REG_SESSION_KILL + 4 * msg.KILL_WORDS:
            expect(model.kill_words["session"][(addr - msg.REG_SESSION_KILL) // 4])
        elif msg.REG_ACCOUNT_KILL <= addr < msg.REG_ACCOUNT_KILL + 4 * msg.KILL_WORDS:
            expect(model.kill_words["account"][(addr - msg.REG_ACCOUNT_KILL) // 4])
        elif msg.REG_REJECT_NEW <= addr < msg.REG_REJECT_NEW + 4 * msg.KILL_WORDS:
            word = (addr - msg.REG_REJECT_NEW) // 4
            for bit in range(32):
                account = 32 * word + bit
                states = model.reject_line(account).possible(cycle) if account < self.num_sessions else [False]
                if len(states) == 1 and bool(value >> bit & 1) != bool(states[0]):
                    read = value >> bit & 1
                    self.error(f"{where}: account {account} reject-new reads {read}, expected {int(states[0])}")
        elif msg.REG_COUNTERS <= addr < msg.REG_COUNTERS + 4 * len(msg.COUNTER_NAMES):
            name = msg.COUNTER_NAMES[(addr - msg.REG_COUNTERS) // 4]
            if not self.quiet(cycle):
                self.error(f"{where}: {name} read with traffic in flight; the testbench must read counters when quiet")
                return
            expected = model.counters[name]
            allowed = {expected}
            if name == "CNT_FAULTS":
                # Two faults of one feedback frame may be logged once
                allowed = set(range(expected - model.merged_faults, expected + 1))
            if name == "CNT_ORD_RX":
                gapped = sum(1 for f in self.epoch.orders if f.gapped)
                allowed = set(range(expected, expected + gapped + 1))
            if value not in allowed:
                self.error(f"{where}: {name} is {value}, expected {sorted(allowed)}")
        elif addr == msg.REG_ERRLOG_STATUS:
            if model.merged_faults:
                model.note(f"{where}: ERRLOG_STATUS not compared after a feedback frame with two faults")
            elif self.quiet(cycle):
                expect(model.errlog_held, 0x1F)
        elif addr == msg.REG_MC_STATUS:
            self.check_mass_cancel_status(cycle, value, where)
        elif msg.REG_MC_SESSION_PENDING <= addr < msg.REG_MC_SESSION_PENDING + 4 * msg.KILL_WORDS:
            self.check_pending_word(msg.MC_SESSION, (addr - msg.REG_MC_SESSION_PENDING) // 4, cycle, value, where)
        elif msg.REG_MC_ACCOUNT_PENDING <= addr < msg.REG_MC_ACCOUNT_PENDING + 4 * msg.KILL_WORDS:
            self.check_pending_word(msg.MC_ACCOUNT, (addr - msg.REG_MC_ACCOUNT_PENDING) // 4, cycle, value, where)
        elif addr in (msg.REG_IRQ_STATUS, msg.REG_CYCLE_HI, msg.REG_ERRLOG_CAUSE, msg.REG_ERRLOG_ENTRY,
                      msg.REG_ERRLOG_TIME_LO, msg.REG_ERRLOG_TIME_HI):
            pass
        elif addr in (msg.REG_TBL_CMD, msg.REG_MC_CMD, msg.REG_RECOVER_CMD, msg.REG_SESSION_RESET, msg.REG_ERRLOG_POP):
            pass
        else:
            expect(0)

    def scope_done(self, scope, index, written, cycle, where):
        """Check a scope that reads done and forget it."""
        model = self.model
        if cycle < written + 2 * self.num_orders:
            self.error(f"{where}: mass cancel scope {scope}/{index} done {cycle - written} cycles after its MC_CMD "
                       f"of cycle {written}, less than one pass of {2 * self.num_orders}")
        for order in model.open_in_scope(scope, index):
            self.error(f"{where}: scope {scope}/{index} done with order {order.session}/{order.clord} still open")
        del model.mass_cancel["requests"][(scope, index)]
        model.mass_cancel["since"].pop((scope, index), None)

    def check_mass_cancel_status(self, cycle, value, where, kinds=True):
        """Busy from the cycle after a request until a full later pass finds its scopes closed."""
        mass = self.model.mass_cancel
        requests = mass["requests"] if mass is not None else {}
        settled = {key: written for key, written in requests.items() if cycle >= written + 2}
        if not settled:
            return
        busy = value & 1
        if not busy:
            if kinds and value & 0xE:
                self.error(f"{where}: MC_STATUS 0x{value:x} shows pending scopes while not busy")
            for (scope, index), written in settled.items():
                self.scope_done(scope, index, written, cycle, where)
            return
        if kinds:
            for scope, bit in ((msg.MC_SESSION, 1), (msg.MC_ACCOUNT, 2), (msg.MC_GLOBAL, 3)):
                young = [written for (kind, _), written in settled.items()
                         if kind == scope and cycle < written + 2 * self.num_orders]
                if young and not value >> bit & 1:
                    self.error(f"{where}: MC_STATUS 0x{value:x} without bit {bit}, a scope of that kind "
                               "was requested less than a pass ago")
            if (msg.MC_GLOBAL, 0) in settled and not value >> 3 & 1:
                self.scope_done(msg.MC_GLOBAL, 0, settled[(msg.MC_GLOBAL, 0)], cycle, where)

    def check_pending_word(self, scope, word, cycle, value, where):
        """Compare a word of MC_SESSION_PENDING or MC_ACCOUNT_PENDING with the scopes requested."""
        mass = self.model.mass_cancel
        requests = mass["requests"] if mass is not None else {}
        for bit in range(32):
            index = 32 * word + bit
            written = requests.get((scope, index))
            read = value >> bit & 1
            if index >= self.num_sessions or written is None:
                if read:
                    self.error(f"{where}: pending bit of scope {scope}/{index} set with no MC_CMD pending")
            elif cycle >= written + 2 and not read:
                self.scope_done(scope, index, written, cycle, where)

    # End of the epoch

    def finish(self):
        model = self.model
        for stream in ("m_exch", "m_client"):
            frames = self.epoch.outputs[stream]
            for frame in frames[self.pointer[stream] :]:
                if frame.generated:
                    self.consume_generated(stream, frame)
                    continue
                self.error(f"unexpected {stream} frame at cycle {frame.first}: {frame.data.hex()}", frame.first)
        for label, c0, account in self.late_reject_new:
            faults = [earliest for earliest, _, owner in model.faults if owner is None or owner == account]
            if not any(earliest <= c0 + 14 for earliest in faults):
                self.error(f"{label}: rejected for reject-new with no fault before its c15", c0)
            else:
                model.note(f"{label}: reject-new from a fault found in the same cycles, either outcome allowed")
        mass = model.mass_cancel
        if mass is not None:
            missing = set(mass["cancelled"]) ^ mass["notices"]
            if missing:
                self.error(f"generated cancels without their cancel notice or the reverse: {sorted(missing)[:8]}")

    def summary(self):
        if not self.latencies:
            return "no outcomes"
        text = f"latency min {min(self.latencies)} max {max(self.latencies)} over {len(self.latencies)} outcomes"
        if self.ready_latencies:
            text += (
                f"; with the stream ready since c0: min {min(self.ready_latencies)} "
                f"max {max(self.ready_latencies)} over {len(self.ready_latencies)}"
            )
        if self.lost:
            text += f"; {self.lost} lost in flight at reset"
        return text

    def coverage(self):
        """Outcome counts by reason, for the log."""
        counts = sorted(self.reason_counts.items(), key=lambda item: -1 if item[0] is None else item[0])
        text = ", ".join(f"{msg.reason_name(reason)} {count}" for reason, count in counts)
        if self.either:
            text += f"; {self.either} outcomes where either result was allowed"
        return text or "no outcomes"

"""Client and exchange models of the top-level testbench."""

import cocotb

from model import messages as msg


class Client:
    """Builds client requests with the sequence numbers the gate expects."""

    def __init__(self, tb, rng):
        self.tb = tb
        self.rng = rng
        self.seq = {}
        self.clord = {}

    def reset(self):
        self.seq = {}

    def next_seq(self, session):
        return self.seq.get(session, 1)

    def next_clord(self, session):
        value = self.clord.get(session, 1000)
        self.clord[session] = value + 1
        return value

    def new(self, session, instrument, side, price, quantity, clord=None):
        return msg.Message(
            type=msg.NEW,
            session=session,
            clord=self.next_clord(session) if clord is None else clord,
            instrument=instrument,
            side=side,
            price=price,
            quantity=quantity,
            client=bytes(self.rng.getrandbits(8) for _ in range(32)),
            aux=self.rng.getrandbits(16),
            reserved=self.rng.getrandbits(8),
            flags=self.rng.getrandbits(8) & 0xFE,
        )

    def cancel(self, session, clord):
        return msg.Message(type=msg.CANCEL, session=session, clord=clord, client=bytes(range(32)))

    def replace(self, session, clord, instrument, side, price, quantity):
        return msg.Message(
            type=msg.REPLACE,
            session=session,
            clord=clord,
            instrument=instrument,
            side=side,
            price=price,
            quantity=quantity,
            client=bytes(range(32, 64)),
        )

    def stamp(self, message, advance=True):
        """Give the message the session's next number; advance it if the gate will."""
        message.seq = self.next_seq(message.session)
        if advance:
            self.seq[message.session] = message.seq + 1
        return message

    def send(self, message, advance=True, stamp=True):
        if stamp:
            self.stamp(message, advance)
        self.tb.send_order(message.encode())
        return message

    async def send_at(self, message, cycle, advance=True):
        self.stamp(message, advance)
        await self.tb.send_order_at(message.encode(), cycle)
        return message


class ExchangeOrder:
    def __init__(self, message):
        self.session = message.session
        self.clord = message.clord
        self.instrument = message.instrument
        self.side = message.side
        self.price = message.price
        self.total = message.quantity
        self.executed = 0
        self.live = True
        self.acked = False


class Exchange:
    """Answers requests seen on m_exch with acks, fills, cancel-acks and rejects on s_fb."""

    def __init__(self, tb, rng, reject_new=0.05, fill=0.6, full_fill=0.4, reject_replace=0.1,
                 delay=(1, 40), better_price=0.3, auto=True):
        self.tb = tb
        self.rng = rng
        self.reject_new = reject_new
        self.fill = fill
        self.full_fill = full_fill
        self.reject_replace = reject_replace
        self.delay = delay
        self.better_price = better_price
        self.auto = auto
        self.book = {}
        self.seq = {}
        self.scheduled = []
        self.actions = 0
        self.sent = 0
        tb.listeners.append(self.on_output)
        self.task = cocotb.start_soon(self.run())

    def on_output(self, stream, frame):
        if stream != "m_exch":
            return
        if not self.auto:
            return
        message = msg.decode(frame.data)
        due = self.tb.cycle + self.rng.randint(*self.delay)
        key = (message.session, message.clord)
        if message.type == msg.NEW:
            self.book[key] = ExchangeOrder(message)
            if self.rng.random() < self.reject_new:
                self.schedule(due, ("reject", key, msg.KIND_NEW))
                return
            self.schedule(due, ("ack", key, msg.KIND_NEW))
            if self.rng.random() < self.fill:
                count = self.rng.randint(1, 3)
                for n in range(count):
                    self.schedule(due + 8 * (n + 1) + self.rng.randint(0, 60), ("fill", key, None))
        elif message.type == msg.CANCEL:
            self.schedule(due, ("cancel", key, None))
        elif message.type == msg.REPLACE:
            self.schedule(due, ("replace", key, (message.price, message.quantity)))

    def schedule(self, due, action):
        self.actions += 1
        self.scheduled.append((due, self.actions, action))

    def feedback(self, type_, order, kind=0, price=0, quantity=0, seq=None):
        """Build one feedback message for an order and give it the next s_fb number."""
        number = self.seq.get(order.session, 1) if seq is None else seq
        self.seq[order.session] = number + 1
        return msg.Message(
            type=type_,
            session=order.session,
            seq=number,
            clord=order.clord,
            instrument=order.instrument,
            side=order.side,
            kind=kind,
            price=price,
            quantity=quantity,
        )

    def send(self, message):
        self.tb.send_feedback(message.encode())
        self.sent += 1

    def act(self, action):
        kind, key, argument = action
        order = self.book.get(key)
        if order is None:
            return
        if kind == "ack":
            if order.live:
                order.acked = True
                self.send(self.feedback(msg.ACK, order, kind=msg.KIND_NEW))
        elif kind == "reject":
            if order.live:
                order.live = False
                self.send(self.feedback(msg.EXCH_REJECT, order, kind=msg.KIND_NEW))
        elif kind == "fill":
            if not order.live or not order.acked:
                return
            remaining = order.total - order.executed
            if self.rng.random() < self.full_fill:
                quantity = remaining
            else:
                quantity = self.rng.randint(1, remaining)
            price = order.price
            if self.rng.random() < self.better_price:
                step = self.rng.randint(1, 5)
                price = order.price + step if order.side == msg.SELL else max(order.price - step, 1)
            order.executed += quantity
            if order.executed >= order.total:
                order.live = False
            self.send(self.feedback(msg.FILL, order, price=price, quantity=quantity))
        elif kind == "cancel":
            if order.live:
                order.live = False
                self.send(self.feedback(msg.CANCEL_ACK, order, kind=msg.KIND_CANCEL))
            else:
                self.send(self.feedback(msg.EXCH_REJECT, order, kind=msg.KIND_CANCEL))
        elif kind == "replace":
            price, total = argument
            if not order.live or self.rng.random() < self.reject_replace:
                self.send(self.feedback(msg.EXCH_REJECT, order, kind=msg.KIND_REPLACE))
                return
            order.price = price
            order.total = total
            if order.executed >= total:
                order.live = False
            self.send(self.feedback(msg.ACK, order, kind=msg.KIND_REPLACE))

    async def run(self):
        while True:
            await self.tb.cycles(4)
            if not self.scheduled:
                continue
            now = self.tb.cycle
            due = [item for item in self.scheduled if item[0] <= now]
            if not due:
                continue
            self.scheduled = [item for item in self.scheduled if item[0] > now]
            for _, _, action in sorted(due):
                self.act(action)

    def busy(self):
        return bool(self.scheduled)


class RandomRequests:
    """Random new orders, cancels and replaces for a configuration."""

    def __init__(self, client, config, rng, num_sessions, num_instruments, book=None,
                 cancel=0.1, replace=0.1, malformed=0.03):
        self.client = client
        self.config = config
        self.rng = rng
        self.num_sessions = num_sessions
        self.num_instruments = num_instruments
        self.book = book
        self.cancel = cancel
        self.replace_share = replace
        self.malformed = malformed
        self.sent = {}

    def enabled(self, session):
        entry = self.config.sessions.get(session)
        return session < self.num_sessions and entry is not None and entry.enabled

    def known_order(self, session):
        """A live order at the exchange if there is one, else any order this session sent."""
        if self.book is not None:
            live = [order for key, order in self.book.items() if key[0] == session and order.live]
            if live:
                order = self.rng.choice(live)
                return order.clord, order.instrument, order.side, order.price, order.total, order.executed
        sent = self.sent.get(session)
        if sent:
            clord, instrument, side, price, quantity = self.rng.choice(sent)
            return clord, instrument, side, price, quantity, 0
        return None

    def price(self, instrument):
        entry = self.config.instruments.get(instrument)
        if entry is None:
            return self.rng.randint(1, 5000)
        span = max(entry.high - entry.low, 1)
        return max(1, self.rng.randint(entry.low - span // 10, entry.high + span // 10))

    def quantity(self, instrument):
        entry = self.config.instruments.get(instrument)
        top = entry.max_quantity if entry is not None else 1000
        return max(1, self.rng.randint(1, top + top // 8))

    def next(self):
        """Return (message, advances) for one random request."""
        rng = self.rng
        session = rng.choice(sorted(self.config.sessions))
        roll = rng.random()
        message = None
        if roll < self.cancel:
            known = self.known_order(session)
            if known is not None:
                message = self.client.cancel(session, known[0] if rng.random() < 0.95 else rng.getrandbits(31))
        elif roll < self.cancel + self.replace_share:
            known = self.known_order(session)
            if known is not None:
                clord, instrument, side, price, total, executed = known
                new_total = max(1, executed + rng.randint(-5, 200))
                message = self.client.replace(session, clord, instrument, side, self.price(instrument), new_total)
        if message is None:
            instruments = sorted(self.config.instruments)
            instrument = rng.choice(instruments) if rng.random() < 0.95 else rng.randrange(self.num_instruments + 8)
            side = rng.getrandbits(1)
            message = self.client.new(session, instrument, side, self.price(instrument), self.quantity(instrument))
            self.sent.setdefault(session, []).append(
                (message.clord, message.instrument, message.side, message.price, message.quantity)
            )
        advances = self.enabled(session)
        if rng.random() < self.malformed and message.type in (msg.NEW, msg.REPLACE):
            choice = rng.randrange(3)
            if choice == 0:
                message.side = 2
            elif choice == 1:
                message.price = 0
            else:
                message.quantity = 0
            advances = False
        return message, advances

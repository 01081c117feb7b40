from dataclasses import dataclass, field

BEAT_CHANNELS = 16
DEFAULT_CHANNELS = 16
DEFAULT_SAMPLES = 64


def packet_beats(channels, samples, channel_limit=128, sample_limit=384):
    # expected count of a context, or None when its shape is not valid and no count ends a packet
    if channels == 0 or channels % BEAT_CHANNELS or channels > channel_limit:
        return None
    if samples == 0 or samples > sample_limit:
        return None
    return channels // BEAT_CHANNELS * samples


@dataclass
class GrantRecord:
    ctx: int
    angle: int
    handshake: int
    offered: int = -1
    key: object = None
    outcome: str = "outstanding"
    done: int = -1
    packet: int = -1


@dataclass
class Packet:
    user: int
    start: int
    beats: int = 0
    last_beat: int = -1
    grant: GrantRecord = None
    matched: bool = False
    overlong: bool = False
    orphan: bool = False
    end: int = -1
    outcome: str = ""

    @property
    def ctx(self):
        return self.user >> 4

    @property
    def angle(self):
        return self.user & 15


@dataclass
class IngressResult:
    grants: list
    packets: list
    lost: dict = field(default_factory=dict)
    discarded: dict = field(default_factory=dict)


class Ingress:
    # pairs packets with grants as seen at the ports, in the cycle numbers of the port monitor

    def __init__(self, counts, fire_timeout, dead=(), dead_from=None):
        self.counts = counts
        self.timeout = fire_timeout
        self.dead = set(dead)
        self.dead_from = dead_from or {}

    def is_dead(self, ctx, cycle):
        if ctx in self.dead:
            return True
        start = self.dead_from.get(ctx)
        return start is not None and cycle >= start

    def count_of(self, ctx):
        if ctx in self.counts:
            return self.counts[ctx]
        return packet_beats(DEFAULT_CHANNELS, DEFAULT_SAMPLES)

    def run(self, grants, beats, end_cycle):
        grants = sorted(grants, key=lambda g: g.handshake)
        result = IngressResult(grants=grants, packets=[])
        self.result = result
        self.table = []
        self.next_grant = 0
        self.grants = grants
        packet = None

        for cycle, user, last in beats:
            self._advance(cycle)
            if packet is not None and packet.grant is not None and cycle - packet.last_beat > self.timeout:
                self._retire(packet.grant, packet.last_beat + self.timeout, "stalled")
                packet.grant = None
                packet.orphan = True
                packet.outcome = "stalled"
                if cycle - packet.last_beat > 2 * self.timeout:
                    self._close(packet, packet.last_beat + 2 * self.timeout, packet.outcome)
                    packet = None
            elif packet is not None and packet.grant is None and cycle - packet.last_beat > self.timeout:
                self._close(packet, packet.last_beat + self.timeout, packet.outcome or "dropped")
                packet = None
            if packet is not None and user != packet.user:
                self._end_short(packet, cycle)
                packet = None
            if packet is None:
                packet = self._start(cycle, user)
            packet.beats += 1
            packet.last_beat = cycle
            count = self.count_of(packet.ctx)
            if packet.overlong or packet.orphan:
                if last:
                    self._close(packet, cycle, packet.outcome or "dropped")
                    packet = None
                continue
            if count is not None and packet.beats == count:
                if last:
                    self._complete(packet, cycle)
                    packet = None
                else:
                    self._overlong(packet, cycle)
                continue
            if last:
                self._end_short(packet, cycle)
                packet = None

        self._advance(end_cycle + 1)
        if packet is not None and packet.grant is not None and end_cycle - packet.last_beat >= self.timeout:
            self._retire(packet.grant, packet.last_beat + self.timeout, "stalled")
            packet.grant = None
        return result

    # grant table

    def _advance(self, cycle):
        # a grant is outstanding from the cycle after its handshake and times out FIRE_TIMEOUT cycles after it
        while self.next_grant < len(self.grants) and self.grants[self.next_grant].handshake < cycle:
            self.table.append(self.grants[self.next_grant])
            self.next_grant += 1
        for grant in [g for g in self.table if g.handshake + self.timeout < cycle]:
            self._retire(grant, grant.handshake + self.timeout, "timeout")

    def _retire(self, grant, cycle, how):
        if grant in self.table:
            self.table.remove(grant)
        dead = self.is_dead(grant.ctx, cycle)
        grant.outcome = "dropped" if dead else "lost"
        grant.done = cycle
        if not dead:
            self.result.lost[grant.ctx] = self.result.lost.get(grant.ctx, 0) + 1

    def _discard(self, packet):
        if not self.is_dead(packet.ctx, packet.start) or not packet.matched:
            self.result.discarded[packet.ctx] = self.result.discarded.get(packet.ctx, 0) + 1

    # packets

    def _start(self, cycle, user):
        packet = Packet(user=user, start=cycle)
        self.result.packets.append(packet)
        own = [g for g in self.table if g.ctx == packet.ctx]
        match = next((g for g in own if g.angle == packet.angle), None)
        if match is None:
            packet.outcome = "unmatched"
            packet.orphan = True
            self._discard(packet)
            return packet
        for older in own[:own.index(match)]:
            self._retire(older, cycle, "superseded")
        self.table.remove(match)
        match.packet = len(self.result.packets) - 1
        packet.grant = match
        packet.matched = True
        if self.is_dead(packet.ctx, cycle) or self.count_of(packet.ctx) is None:
            self._retire(match, cycle, "dropped")
            packet.grant = None
            packet.orphan = True
            packet.outcome = "dropped"
        return packet

    def _complete(self, packet, cycle):
        packet.grant.outcome = "full"
        packet.grant.done = cycle
        self._close(packet, cycle, "complete")

    def _overlong(self, packet, cycle):
        self._retire(packet.grant, cycle, "overlong")
        packet.grant = None
        packet.overlong = True
        packet.outcome = "overlong"
        self._discard(packet)

    def _end_short(self, packet, cycle):
        if packet.grant is not None:
            self._retire(packet.grant, cycle, "short")
            packet.grant = None
            self._discard(packet)
            self._close(packet, cycle, "short")
        else:
            self._close(packet, cycle, packet.outcome or "dropped")

    def _close(self, packet, cycle, outcome):
        packet.end = cycle
        packet.outcome = outcome


def in_flight_peak(result, end_cycle):
    # grants offered and not yet delivered or retired; a release sorts ahead of an offer in the same cycle
    events = []
    for grant in result.grants:
        offered = grant.offered if grant.offered >= 0 else grant.handshake
        events.append((offered, 1))
        events.append((grant.done if grant.done >= 0 else end_cycle + 1, -1))
    level = 0
    peak = 0
    peak_cycle = -1
    for cycle, change in sorted(events):
        level += change
        if level > peak:
            peak, peak_cycle = level, cycle
    return peak, peak_cycle

import zlib
from dataclasses import dataclass, field

from . import beats
from .arithmetic import clamp_eta, correct_jet, event_sums, top_list
from .tables import (COUNT_BAD_RHO, COUNT_CRC, COUNT_ETA_RANGE, COUNT_EVENTS, COUNT_LENGTH,
                     COUNT_MISSING_TRAILER, COUNT_OVER_LENGTH, COUNT_STRAY, NUM_COUNTERS, Config, L, S)
from .words import MASK64, classify, decode_header, decode_jet, decode_trailer

MAX_JETS = 64
RECEIVED_MAX = 127
TIMEOUT_COUNT_MAX = 255
COUNTER_DELAY = 3                     # every increment, events closed included, lands at t + 3
COUNTER_MAX = 0xFFFFFFFF


@dataclass
class EventRecord:
    bx: int
    event_number: int
    rho: int                          # after the RHO_LIMIT clamp
    rho_in: int
    vertices: int
    run_mode: bool
    open_edge: int
    close_edge: int = None
    close_reason: str = None          # trailer, header, timeout or reset
    flags: int = 0
    received: int = 0
    forwarded: int = 0
    jet_words: int = 0                # well-formed jets, not saturated
    crc: int = 0                      # running CRC, final once closed
    trailer: dict = None
    jets: list = field(default_factory=list)
    sums: dict = None
    top: list = None
    end_edge: int = None
    end_tdata: int = None
    summary_edge: int = None
    summary_tdata: int = None
    end_sent: bool = True
    summary_sent: bool = True

    @property
    def flag_names(self):
        return [name for name, value in beats.decode_flags(self.flags).items() if value]


@dataclass
class RunResult:
    jets: list = field(default_factory=list)              # (edge, tdata, tuser, tlast)
    summaries: list = field(default_factory=list)         # (edge, tdata)
    counters: list = field(default_factory=lambda: [0] * NUM_COUNTERS)   # since the last reset
    counter_updates: list = field(default_factory=list)   # (edge taking the increment, counter index)
    events: list = field(default_factory=list)
    open_event: EventRecord = None
    resets: list = field(default_factory=list)            # (first edge, last edge) with rst_ni low
    last_edge: int = None


class Engine:
    """Cycle-aware model of the block from the input stream to both output streams and the counters.

    The framer state, the cumulative counters and the edge count carry over from one call of run
    to the next, so a stream can be given in pieces. A reset drops only the outputs of the same call."""

    def __init__(self, tables, config=None, pileup=True, residual=True):
        self.tables = tables
        self.config = config if config is not None else Config()
        self.pileup = pileup
        self.residual = residual
        self.counters = [0] * NUM_COUNTERS
        self._event = None
        self._next_edge = None
        self._out = None

    # ONE JET
    def correct(self, pt, eta, phi, area, rho, quality=0):
        """One jet through the datapath, with the framer's eta clamp and the header's rho clamp."""
        eta_out, eta_clamped = clamp_eta(self.tables.edges, eta)
        rho_out = min(rho, self.config.rho_limit)
        jet = correct_jet(self.tables, pt, eta_out, phi, area, rho_out, quality,
                          pileup=self.pileup, residual=self.residual)
        jet["eta_in"] = eta
        jet["rho_in"] = rho
        jet["flags"]["eta_clamped"] = eta_clamped
        return jet

    # STREAM
    def run(self, inputs, run_mode=lambda edge: True, start_edge=0, reset=None, drain=True):
        """Feed one word per edge from start_edge on and return every output that they cause.

        inputs[n] is None (TVALID low) or (data, last) sampled at edge start_edge + n. reset(edge)
        is true when rst_ni is sampled low at that edge. With drain set, idle edges follow the
        stream until the open event, if any, has timed out."""
        if self._next_edge is not None and start_edge < self._next_edge:
            raise ValueError(f"start edge {start_edge} is before edge {self._next_edge}, already run")
        self._out = out = RunResult()
        edge = start_edge
        for item in inputs:
            if reset is not None and reset(edge):
                self._reset(edge)
            else:
                self._step(edge, item, run_mode)
            edge += 1

        if drain and self._event is not None and self.config.event_timeout:
            for _ in range(TIMEOUT_COUNT_MAX + 1):
                if self._event is None:
                    break
                self._step(edge, None, run_mode)
                edge += 1

        self._next_edge = edge
        out.last_edge = edge - 1
        out.open_event = self._event
        last_reset = out.resets[-1][1] if out.resets else None
        for landing, k in out.counter_updates:
            if last_reset is None or landing > last_reset:
                out.counters[k] += 1
        self._out = None
        return out

    def _step(self, edge, item, run_mode):
        kind = None if item is None else classify(item[0] & MASK64, int(item[1]))
        event = self._event
        if event is not None:
            # A timeout lowered below the running count between two calls of run closes
            # that event at the next edge.
            count = min(edge - event.open_edge, TIMEOUT_COUNT_MAX)
            timeout = self.config.event_timeout
            if not (timeout and count >= timeout and kind not in ("header", "trailer")):
                self._inside(edge, item, kind, run_mode)
                return
            self._close(edge, "timeout")

        # Outside an event, including a word at the timeout edge
        if kind == "header":
            self._open(edge, item[0] & MASK64, run_mode)
        elif kind is not None:
            self._count(COUNT_STRAY, edge)

    def _inside(self, edge, item, kind, run_mode):
        event = self._event
        if kind is None:
            return
        data = item[0] & MASK64

        if kind == "header":
            event.flags |= beats.FLAG_MISSING_TRAILER
            self._count(COUNT_MISSING_TRAILER, edge)
            self._close(edge, "header")
            self._open(edge, data, run_mode)
            return

        if kind == "trailer":
            trailer = decode_trailer(data)
            event.trailer = trailer
            if trailer["jet_count"] != event.received:
                event.flags |= beats.FLAG_LENGTH
                self._count(COUNT_LENGTH, edge)
            if trailer["crc"] != event.crc:
                event.flags |= beats.FLAG_CRC
                self._count(COUNT_CRC, edge)
            self._close(edge, "trailer")
            return

        event.crc = zlib.crc32(data.to_bytes(8, "little"), event.crc)
        if kind == "malformed":
            self._count(COUNT_STRAY, edge)
            return

        # The over-length rule is applied in both modes, and the length check compares the trailer
        # with the saturated received count.
        event.jet_words += 1
        event.received = min(event.received + 1, RECEIVED_MAX)
        if event.jet_words > MAX_JETS:
            if event.jet_words == MAX_JETS + 1:
                event.flags |= beats.FLAG_OVER_LENGTH
                self._count(COUNT_OVER_LENGTH, edge)
            return
        if event.run_mode:
            self._forward(edge, data)

    def _forward(self, edge, data):
        event = self._event
        fields = decode_jet(data)
        jet = self.correct(fields["pt"], fields["eta"], fields["phi"], fields["area"], event.rho,
                           fields["quality"])
        jet["index"] = event.forwarded
        jet["edge_in"] = edge
        if jet["flags"]["eta_clamped"]:
            event.flags |= beats.FLAG_ETA_CLAMPED
            self._count(COUNT_ETA_RANGE, edge)
        event.forwarded += 1
        event.jets.append(jet)
        jet["edge_out"] = edge + L
        self._out.jets.append((edge + L, beats.jet_beat(jet), event.bx, 0))

    def _open(self, edge, data, run_mode):
        header = decode_header(data)
        rho = header["rho"]
        event = EventRecord(bx=header["bx"], event_number=header["event_number"],
                            rho=min(rho, self.config.rho_limit), rho_in=rho,
                            vertices=header["vertices"], run_mode=bool(run_mode(edge)),
                            open_edge=edge)
        event.crc = zlib.crc32(data.to_bytes(8, "little"))
        if rho > self.config.rho_limit:
            event.flags |= beats.FLAG_BAD_RHO
            self._count(COUNT_BAD_RHO, edge)
        if not event.run_mode:
            event.flags |= beats.FLAG_CONFIG_EVENT
        self._event = event

    def _close(self, edge, reason):
        event = self._event
        self._event = None
        event.close_edge = edge
        event.close_reason = reason
        if reason == "timeout":
            event.flags |= beats.FLAG_MISSING_TRAILER
            self._count(COUNT_MISSING_TRAILER, edge)
        self._count(COUNT_EVENTS, edge)

        # A configuration-mode event has no forwarded jets, so its sums and list come out empty.
        event.sums = event_sums(event.jets, self.config)
        event.top = top_list(event.jets)
        event.end_edge = edge + L
        event.end_tdata = beats.end_beat(event.flags, event.forwarded, event.received,
                                         event.event_number, event.bx)
        event.summary_edge = edge + S
        event.summary_tdata = beats.summary_record(
            event.bx, event.event_number, event.rho, event.vertices, event.received, event.forwarded,
            event.flags, event.sums, event.top)
        self._out.jets.append((event.end_edge, event.end_tdata, event.bx, 1))
        self._out.summaries.append((event.summary_edge, event.summary_tdata))
        self._out.events.append(event)

    def _count(self, k, edge):
        self.counters[k] = min(self.counters[k] + 1, COUNTER_MAX)
        self._out.counter_updates.append((edge + COUNTER_DELAY, k))

    def _reset(self, edge):
        out = self._out
        if self._event is not None:
            event = self._event
            event.close_reason = "reset"
            event.close_edge = edge
            event.end_sent = event.summary_sent = False
            out.events.append(event)
            self._event = None
        out.jets = [beat for beat in out.jets if beat[0] < edge]
        out.summaries = [beat for beat in out.summaries if beat[0] < edge]
        out.counter_updates = [update for update in out.counter_updates if update[0] < edge]
        for event in out.events:
            if event.end_edge is not None and event.end_edge >= edge:
                event.end_sent = False
            if event.summary_edge is not None and event.summary_edge >= edge:
                event.summary_sent = False
        self.counters = [0] * NUM_COUNTERS
        if out.resets and out.resets[-1][1] == edge - 1:
            out.resets[-1] = (out.resets[-1][0], edge)
        else:
            out.resets.append((edge, edge))

import bisect
import math

from packing import EVENT_FLAGS, OUT_END_WORD, OUT_JET_WORD, SUMMARY, top_entries
from regs import REGS
from rjec_model import Config, Engine, L, S, Tables

NEVER = math.inf
COUNTER_DELAY = 3
STATUS_SLACK = 4

CONFIG_FIELDS = {REGS.HT_PT_MIN: ("ht_pt_min", 16), REGS.HT_ETA_MAX: ("ht_eta_max", 11),
                 REGS.MHT_PT_MIN: ("mht_pt_min", 16), REGS.MHT_ETA_MAX: ("mht_eta_max", 11),
                 REGS.RHO_LIMIT: ("rho_limit", 12), REGS.EVENT_TIMEOUT: ("event_timeout", 8)}
CONSTANTS = {REGS.ID: REGS.ID_VALUE, REGS.VERSION: REGS.VERSION_VALUE,
             REGS.LATENCY: (S << 8) | L}


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def table_map(pileup, residual):
    """Address -> (table, row, column, width, is_signed) of every mapped table entry."""
    entries = {}
    for k in range(65):
        entries[REGS.EDGE(k)] = ("edges", k, None, 12, True)
    for b in range(64):
        entries[REGS.INV_WIDTH(b)] = ("invw", b, None, 16, False)
        if pileup:
            entries[REGS.FACTOR(b)] = ("factor", b, None, 16, False)
        for m in range(5):
            entries[REGS.KNOT(b, m)] = ("knots", b, m, 16, False)
        for seg in range(4):
            for power in range(5):
                entries[REGS.COEF(b, seg, power)] = ("coef", 4 * b + seg, power, 20, True)
    if residual:
        for i in range(64):
            for j in range(32):
                entries[REGS.RESIDUAL(i, j)] = ("grid", i, j, 16, False)
    return entries


# DECODING FOR MESSAGES
def decode_jet_stream(beat):
    edge, tdata, tuser, tlast = beat
    if tdata is None:
        return {"edge": edge, "tdata": None}
    layout = OUT_END_WORD if tlast else OUT_JET_WORD
    fields = {"edge": edge, "tuser": tuser, "tlast": tlast}
    fields.update(layout.unpack(tdata, signed=("eta",)))
    if tlast:
        fields["flags"] = flag_names(fields["flags"])
    return fields


def flag_names(flags):
    return "+".join(name for name, value in EVENT_FLAGS.unpack(flags).items() if value) or "none"


def decode_summary(beat):
    edge, tdata = beat
    if tdata is None:
        return {"edge": edge, "tdata": None}
    fields = {"edge": edge}
    fields.update(SUMMARY.unpack(tdata, signed=("mhtx", "mhty")))
    fields["flags"] = flag_names(fields["flags"])
    entries = top_entries(fields.pop("top"))
    for k, entry in enumerate(entries):
        fields[f"list{k}"] = (f"valid {entry['valid']} pt {entry['pt']} eta {entry['eta']} "
                              f"phi {entry['phi']} index {entry['index']}")
    return fields


def describe_mismatch(stream, index, expected, seen, decode):
    lines = [f"{stream} beat {index}: first mismatch"]
    if expected is None:
        lines.append(f"  unexpected beat {decode(seen)}")
        return "\n".join(lines)
    if seen is None:
        lines.append(f"  missing beat {decode(expected)}")
        return "\n".join(lines)
    want, got = decode(expected), decode(seen)
    for key in want:
        if key.startswith("list") and want[key] == got.get(key) and want[key].startswith("valid 0"):
            continue
        marker = "  " if want[key] == got.get(key) else "!="
        lines.append(f"  {marker} {key:<16} expected {want[key]!s:<40} seen {got.get(key)}")
    return "\n".join(lines)


class Scoreboard:
    def __init__(self, record, pileup, residual):
        self.record = record
        self.pileup = pileup
        self.residual = residual
        self.tables = table_map(pileup, residual)
        self.reset_edges = sorted(record.resets)
        self.transfers = sorted((t for t in record.transfers if not t.aborted and t.end is not None),
                                key=lambda t: t.access)
        self.accepted = [t for t in self.transfers
                         if t.write and t.pslverr == 0 and t.strb == 0xF]
        self.mode_writes = [(t.access, t.wdata & REGS.CONTROL_MODE_RUN)
                            for t in self.accepted if t.addr == REGS.CONTROL]
        self.clears = [(t.access, t.wdata) for t in self.accepted if t.addr == REGS.COUNTER_CLEAR]
        self.problems = []
        self._windows = {}

    # RESET AND MODE HISTORY
    def last_reset(self, edge):
        """Latest edge before edge at which rst_ni was sampled low, or None."""
        index = bisect.bisect_left(self.reset_edges, edge)
        return self.reset_edges[index - 1] if index else None

    def reset_within(self, low, high):
        index = bisect.bisect_left(self.reset_edges, low)
        return index < len(self.reset_edges) and self.reset_edges[index] <= high

    def mode_before(self, edge):
        reset = self.last_reset(edge)
        mode = 0
        for when, value in self.mode_writes:
            if when >= edge:
                break
            if reset is None or when > reset:
                mode = value
        return mode

    # MODEL
    def run_model(self):
        record = self.record
        engine = Engine(Tables.flat(), Config(), pileup=bool(self.pileup), residual=bool(self.residual))
        resets = set(self.reset_edges)
        operations = []
        for index, edge in enumerate(self.reset_edges):
            if index == 0 or self.reset_edges[index - 1] != edge - 1:
                operations.append((edge, 0, "reset", None))
        for transfer in self.accepted:
            operations.append((transfer.access, 1, "write", transfer))
        operations.sort(key=lambda item: (item[0], item[1]))

        self.jets, self.summaries, self.counter_updates, self.events = [], [], [], []
        cursor = record.first

        def run(last, drain=False):
            nonlocal cursor
            if last < cursor and not drain:
                return
            inputs = [record.inputs.get(edge) for edge in range(cursor, last + 1)]
            out = engine.run(inputs, run_mode=self.mode_before, start_edge=cursor,
                             reset=lambda edge: edge in resets, drain=drain)
            self.jets += out.jets
            self.summaries += out.summaries
            self.counter_updates += out.counter_updates
            self.events += out.events
            self.open_event = out.open_event
            cursor = max(cursor, last + 1)

        for edge, _, kind, transfer in operations:
            if kind == "reset":
                run(edge - 1)
                engine.config = Config()
            else:
                run(edge)
                self.apply_write(engine, transfer)
        self.open_event = None
        run(record.last, drain=True)
        if self.open_event is not None:
            self.events.append(self.open_event)

        self.jets = [beat for beat in self.jets
                     if beat[0] <= record.last and not self.reset_within(beat[0] - L, beat[0])]
        self.summaries = [beat for beat in self.summaries
                          if beat[0] <= record.last and not self.reset_within(beat[0] - S, beat[0])]
        self.counter_updates = [(landing, k) for landing, k in self.counter_updates
                                if not self.reset_within(landing - COUNTER_DELAY, landing)]
        self._updates = set(self.counter_updates)

    def apply_write(self, engine, transfer):
        addr, value = transfer.addr, transfer.wdata
        if addr in CONFIG_FIELDS:
            name, width = CONFIG_FIELDS[addr]
            setattr(engine.config, name, value & ((1 << width) - 1))
        elif addr in self.tables:
            table, row, column, width, is_signed = self.tables[addr]
            value &= (1 << width) - 1
            if is_signed:
                value = signed(value, width)
            target = getattr(engine.tables, table)
            if column is None:
                target[row] = value
            else:
                target[row][column] = value

    # OUTPUT STREAMS
    def compare_streams(self):
        for stream, expected, seen, decode in (
                ("m_axis_jet", self.jets, self.record.jets, decode_jet_stream),
                ("m_axis_sum", self.summaries, self.record.summaries, decode_summary)):
            mismatches = 0
            first = None
            for index in range(max(len(expected), len(seen))):
                want = expected[index] if index < len(expected) else None
                got = seen[index] if index < len(seen) else None
                if want != got:
                    mismatches += 1
                    if first is None:
                        first = describe_mismatch(stream, index, want, got, decode)
            if mismatches:
                self.problems.append(f"{stream}: {mismatches} of {len(expected)} expected beats differ "
                                     f"({len(seen)} seen)\n{first}")

    def check_invariants(self):
        """Rules of the output formats that hold whatever the model says."""
        problems = []
        pending_bx = []
        ends = {}
        previous = None
        for edge, tdata, tuser, tlast in self.record.jets:
            if tdata is None:
                continue
            # A reset can leave a jet packet without its end beat.
            if previous is not None and self.reset_within(previous, edge):
                pending_bx = []
            previous = edge
            if tlast:
                end = OUT_END_WORD.unpack(tdata)
                if end["kind"] != 0b11 or end["reserved"] or end["bx"] != tuser:
                    problems.append(f"edge {edge}: malformed end beat {decode_jet_stream((edge, tdata, tuser, 1))}")
                if any(bx != end["bx"] for bx in pending_bx):
                    problems.append(f"edge {edge}: jets with another BX id before the end beat of BX {end['bx']}")
                if len(pending_bx) != end["jets_forwarded"]:
                    problems.append(f"edge {edge}: {len(pending_bx)} jets before an end beat that counts "
                                    f"{end['jets_forwarded']}")
                ends.setdefault(self.last_reset(edge), []).append(end)
                pending_bx = []
                continue
            jet = OUT_JET_WORD.unpack(tdata)
            saturated_or_overflow = bool(jet["flags"] & 0b00110)
            if jet["kind"] != 0b01 or (jet["pt"] == 0xFFFF) != saturated_or_overflow or \
                    jet["index"] != len(pending_bx):
                problems.append(f"edge {edge}: malformed jet beat {decode_jet_stream((edge, tdata, tuser, 0))}")
            pending_bx.append(tuser)

        numbers = {}
        for edge, tdata in self.record.summaries:
            if tdata is None:
                continue
            epoch = self.last_reset(edge)
            number = numbers[epoch] = numbers.get(epoch, -1) + 1
            epoch_ends = ends.get(epoch, [])
            summary = SUMMARY.unpack(tdata)
            entries = top_entries(summary["top"])
            valid = [entry for entry in entries if entry["valid"]]
            if summary["reserved"] or summary["top_count"] != len(valid) or \
                    entries[:len(valid)] != valid or \
                    any(entry["pt"] or entry["eta"] or entry["phi"] or entry["index"]
                        for entry in entries[len(valid):]) or \
                    any(a["pt"] < b["pt"] or (a["pt"] == b["pt"] and a["index"] > b["index"])
                        for a, b in zip(valid, valid[1:])):
                problems.append(f"edge {edge}: malformed summary {decode_summary((edge, tdata))}")
            if number < len(epoch_ends):
                end = epoch_ends[number]
                if any(summary[key] != end[key] for key in
                       ("bx", "event_number", "jets_received", "jets_forwarded", "flags")):
                    problems.append(f"edge {edge}: summary {number} does not match its end beat")
        self.problems += problems[:10]

    # CONFIG_ACTIVE
    def config_active(self, edge):
        """CONFIG_ACTIVE after edge: 0, 1, or None while the specification allows either.

        Also returns the edge of the MODE = 0 write whose window applies."""
        reset = self.last_reset(edge + 1)
        writes = [(when, mode) for when, mode in self.mode_writes
                  if when <= edge and (reset is None or when > reset)]
        runs = [when for when, mode in writes if mode]
        if not runs:
            return 1, None
        later = [when for when, mode in writes if not mode and when > runs[-1]]
        if not later:
            return 0, None
        low, high = self.rise_window(later[0], reset)
        if edge < low:
            return 0, later[0]
        if edge >= high:
            return 1, later[0]
        return None, later[0]

    def rise_window(self, write, reset):
        """Edges between which CONFIG_ACTIVE rises after a MODE = 0 write at edge write."""
        if write not in self._windows:
            last_summary = -NEVER
            for event in self.events:
                if not event.run_mode or event.open_edge > write or event.close_reason == "reset" or \
                        (reset is not None and event.open_edge <= reset):
                    continue
                close = NEVER if event.close_edge is None else event.close_edge
                last_summary = max(last_summary, close + S)
            if last_summary >= write:
                self._windows[write] = (last_summary + 1, last_summary + 4)
            else:
                self._windows[write] = (write, write + 4)
        return self._windows[write]

    def event_open(self, edge):
        for event in self.events:
            close = NEVER if event.close_edge is None else event.close_edge
            if event.open_edge <= edge < close:
                return 1
        return 0

    def run_beats(self, edge, loose):
        for event in self.events:
            if not event.run_mode:
                continue
            close = NEVER if event.close_edge is None else event.close_edge
            end = close if event.close_reason == "reset" else close + S
            if loose:
                if event.open_edge <= edge <= end:
                    return True
            else:
                if event.close_reason != "reset" and close <= edge <= end:
                    return True
                for jet in event.jets:
                    if jet["edge_in"] <= edge <= min(jet["edge_in"] + L, end):
                        return True
        return False

    def check_status(self, transfer, observations):
        edge = transfer.access - 1
        value = transfer.prdata
        where = f"STATUS read at edge {transfer.access}"
        if value >> 3:
            self.problems.append(f"{where}: unused bits set in 0x{value:x}")
        active, window = self.config_active(edge)
        seen = value & REGS.STATUS_CONFIG_ACTIVE
        if active is None:
            observations.setdefault(window, []).append((edge, int(bool(seen)), where))
        elif int(bool(seen)) != active:
            self.problems.append(f"{where}: CONFIG_ACTIVE {int(bool(seen))}, expected {active}")

        span = range(edge - STATUS_SLACK, edge + STATUS_SLACK + 1)
        opened = {self.event_open(x) for x in span}
        seen = int(bool(value & REGS.STATUS_EVENT_OPEN))
        if len(opened) == 1 and seen not in opened:
            self.problems.append(f"{where}: event-open bit {seen}, expected {opened.pop()}")
        seen = int(bool(value & REGS.STATUS_DRAINING))
        if all(self.run_beats(x, loose=False) for x in span) and not seen:
            self.problems.append(f"{where}: run-mode beats in flight but STATUS bit 2 clear")
        if not any(self.run_beats(x, loose=True) for x in span) and seen:
            self.problems.append(f"{where}: no run-mode beat in flight but STATUS bit 2 set")

    # COUNTERS
    def counter_value(self, k, edge):
        """Counter k as a read whose PENABLE is first sampled high at edge returns it."""
        start = self.last_reset(edge)
        start = -NEVER if start is None else start
        bump = 0
        for when, bits in self.clears:
            if start < when < edge and bits >> k & 1:
                start = when
                bump = 1 if (when, k) in self._updates else 0
        return bump + sum(1 for landing, kk in self.counter_updates
                          if kk == k and start < landing <= edge - 1)

    # APB
    def check_transfers(self):
        config = Config()
        tables = {}
        observations = {}
        resets = iter(self.reset_edges + [NEVER])
        next_reset = next(resets)

        for transfer in self.transfers:
            edge = transfer.access
            while next_reset < edge:
                config = Config()
                tables = {}
                next_reset = next(resets)
            addr, write = transfer.addr, transfer.write
            where = f"{'write' if write else 'read'} of 0x{addr:04x} at edge {edge}"

            # PSLVERR
            gated = None
            if addr & 3:
                error = 1
            elif addr in CONSTANTS or addr in (REGS.BUILD_OPTIONS, REGS.STATUS) or \
                    REGS.COUNTER(0) <= addr <= REGS.COUNTER(REGS.NUM_COUNTERS - 1):
                error = int(write)
            elif addr in (REGS.CONTROL, REGS.COUNTER_CLEAR):
                error = 0
            elif addr in CONFIG_FIELDS:
                error = 0 if not write else None
                gated = write
            elif addr in self.tables:
                error = None
                gated = True
            else:
                error = 1
            if write and transfer.strb != 0xF and error != 1:
                error, gated = 1, False

            if gated:
                before, window = self.config_active(edge - 1)
                after, _ = self.config_active(edge)
                error = None if before is None or before != after else 1 - before
                if error is None:
                    observations.setdefault(window, []).append((edge - 1, 1 - transfer.pslverr, where))
            if transfer.pslverr is None or (error is not None and transfer.pslverr != error):
                self.problems.append(f"{where}: PSLVERR {transfer.pslverr}, expected {error}")
            if (write or transfer.pslverr) and transfer.prdata != 0:
                self.problems.append(f"{where}: PRDATA 0x{transfer.prdata:x} on a write or error")

            # READ DATA
            if not write and not transfer.pslverr:
                expected = None
                if addr in CONSTANTS:
                    expected = CONSTANTS[addr]
                elif addr == REGS.BUILD_OPTIONS:
                    expected = (REGS.BUILD_OPTIONS_PILEUP if self.pileup else 0) | \
                               (REGS.BUILD_OPTIONS_RESIDUAL if self.residual else 0)
                elif addr == REGS.CONTROL:
                    expected = self.mode_before(edge)
                elif addr == REGS.COUNTER_CLEAR:
                    expected = 0
                elif addr in CONFIG_FIELDS:
                    expected = getattr(config, CONFIG_FIELDS[addr][0])
                elif addr in self.tables:
                    expected = tables.get(addr)
                elif REGS.COUNTER(0) <= addr <= REGS.COUNTER(REGS.NUM_COUNTERS - 1):
                    expected = self.counter_value((addr - REGS.COUNTER(0)) // 4, edge)
                elif addr == REGS.STATUS:
                    self.check_status(transfer, observations)
                if expected is not None and transfer.prdata != expected:
                    self.problems.append(f"{where}: read 0x{transfer.prdata:x}, expected 0x{expected:x}")

            # STATE
            if write and transfer.pslverr == 0 and transfer.strb == 0xF:
                if addr in CONFIG_FIELDS:
                    name, width = CONFIG_FIELDS[addr]
                    setattr(config, name, transfer.wdata & ((1 << width) - 1))
                elif addr in self.tables:
                    tables[addr] = transfer.wdata & ((1 << self.tables[addr][3]) - 1)

        # CONFIG_ACTIVE can only rise inside its window
        for window, seen in observations.items():
            seen.sort()
            for (_, first, where), (_, second, later) in zip(seen, seen[1:]):
                if first and not second:
                    self.problems.append(f"CONFIG_ACTIVE seen set at {where} and clear at {later}")

    def compare(self):
        self.run_model()
        self.compare_streams()
        self.check_invariants()
        self.check_transfers()
        return self.problems

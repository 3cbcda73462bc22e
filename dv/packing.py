"""Bit layouts of the packed types of rjec_pkg, for driving and reading struct ports."""


class Layout:
    """A packed struct: fields listed from the most significant down, as in SystemVerilog."""

    def __init__(self, *fields):
        self.fields = []
        offset = 0
        for name, width in reversed(fields):
            self.fields.append((name, width, offset))
            offset += width
        self.fields.reverse()
        self.width = offset
        self.by_name = {name: (width, off) for name, width, off in self.fields}

    def pack(self, **values):
        word = 0
        for name, value in values.items():
            width, off = self.by_name[name]
            word |= (int(value) & ((1 << width) - 1)) << off
        return word

    def unpack(self, word, signed=()):
        out = {}
        for name, width, off in self.fields:
            value = (int(word) >> off) & ((1 << width) - 1)
            if name in signed and value >> (width - 1):
                value -= 1 << width
            out[name] = value
        return out


JET_FIELDS = Layout(("quality", 8), ("area", 8), ("phi", 10), ("eta", 11), ("pt", 16))
HEADER_WORD = Layout(("kind", 2), ("reserved", 6), ("bx", 12), ("event_number", 24), ("rho", 12),
                     ("vertices", 8))
JET_WORD = Layout(("kind", 2), ("reserved", 9), ("quality", 8), ("area", 8), ("phi", 10),
                  ("eta", 11), ("pt", 16))
TRAILER_WORD = Layout(("kind", 2), ("reserved", 23), ("jet_count", 7), ("crc", 32))

EVENT_FLAGS = Layout(("config_event", 1), ("eta_range", 1), ("bad_rho", 1), ("crc", 1),
                     ("length", 1), ("over_length", 1), ("missing_trailer", 1))
FRAMER_EVENTS = Layout(("event_closed", 1), ("eta_range", 1), ("bad_rho", 1), ("crc", 1),
                       ("length", 1), ("over_length", 1), ("missing_trailer", 1), ("stray", 1))

# payload_u as its JET view and its END view; both are 85 bits
JET_PAYLOAD = Layout(("bx", 12), ("rho", 12), ("index", 6), ("eta_clamped", 1), ("saturated", 1),
                     ("quality", 8), ("area", 8), ("phi", 10), ("eta", 11), ("pt", 16))
END_PAYLOAD = Layout(("pad", 8), ("bx", 12), ("event_number", 24), ("rho", 12), ("vertices", 8),
                     ("jets_received", 7), ("jets_forwarded", 7), ("flags", 7))
PAYLOAD_WIDTH = 85

BEAT = Layout(("valid", 1), ("is_end", 1), ("payload", PAYLOAD_WIDTH), ("bin", 6),
              ("eta_weight", 13), ("pt_sub", 16), ("sub_zero", 1), ("log_pt", 16),
              ("coef_row", 8), ("horner_x", 17), ("u_cell", 5), ("u_weight", 13),
              ("response", 20), ("response_clamped", 1), ("residual", 16))

JET_FLAGS = Layout(("response_clamped", 1), ("sub_zero", 1), ("overflow", 1), ("saturated", 1),
                   ("eta_clamped", 1))
RESULT = Layout(("valid", 1), ("is_end", 1), ("payload", PAYLOAD_WIDTH), ("flags", 5), ("bin", 6))

OUT_JET_WORD = Layout(("kind", 2), ("bin", 6), ("flags", 5), ("quality", 8), ("index", 6),
                      ("phi", 10), ("eta", 11), ("pt", 16))
OUT_END_WORD = Layout(("kind", 2), ("reserved", 5), ("flags", 7), ("jets_forwarded", 7),
                      ("jets_received", 7), ("event_number", 24), ("bx", 12))

TOP_ENTRY = Layout(("valid", 1), ("index", 6), ("phi", 10), ("eta", 11), ("pt", 16))
SUMMARY = Layout(("reserved", 96), ("top", 12 * 44), ("top_count", 4), ("mhty", 20), ("mhtx", 20),
                 ("ht", 20), ("sum_flags", 3), ("flags", 7), ("jets_forwarded", 7),
                 ("jets_received", 7), ("vertices", 8), ("rho", 12), ("event_number", 24),
                 ("bx", 12))

TABLE_REQ = Layout(("id", 3), ("we", 1), ("re", 1), ("addr", 11), ("wdata", 20))
TABLE_IDS = {"none": 0, "edge": 1, "invwidth": 2, "factor": 3, "knot": 4, "residual": 5, "coef": 6}

CONFIG = Layout(("run", 1), ("event_timeout", 8), ("rho_limit", 12), ("ht_pt_min", 16),
                ("ht_eta_max", 11), ("mht_pt_min", 16), ("mht_eta_max", 11))


def top_entries(top_bits):
    """Splits the packed list into 12 entries, entry 0 in the low bits."""
    return [TOP_ENTRY.unpack((top_bits >> (44 * k)) & ((1 << 44) - 1), signed=("eta",))
            for k in range(12)]

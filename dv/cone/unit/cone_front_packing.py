from packing import Layout

KIND_CAND = 1
KIND_HEADER = 2
KIND_TRAILER = 3

HEADER_WORD = Layout(("kind", 2), ("reserved", 6), ("bx", 12), ("event_number", 24), ("rho", 12),
                     ("vertices", 8))
CAND_WORD = Layout(("kind", 2), ("reserved", 4), ("weight", 8), ("z0", 10), ("pid", 3),
                   ("phi", 10), ("eta", 11), ("pt", 16))
TRAILER_WORD = Layout(("kind", 2), ("reserved", 23), ("count", 7), ("crc", 32))

CAND = Layout(("pid", 3), ("phi", 10), ("eta", 11), ("pt", 16))
CAND_BEAT = Layout(("valid", 1), ("cand", CAND.width))
CELL = Layout(("valid", 1), ("cand", CAND.width))

FLAGS = Layout(("crc", 1), ("length", 1), ("over_length", 1))
CONTEXT = Layout(("bx", 12), ("event_number", 24), ("rho", 12), ("vertices", 8),
                 ("header_time", 8), ("cand_count", 7), ("flags", FLAGS.width))
CLOSE_BEAT = Layout(("complete", 1), ("incomplete", 1), ("event_info", CONTEXT.width))
FAULTS = Layout(("stray", 1), ("missing_trailer", 1), ("over_length", 1), ("length", 1),
                ("crc", 1))

HANDOFF = Layout(("valid", 1), ("search", 1), ("entry", 2))
ALLOCATE = Layout(("valid", 1), ("overrun", 1), ("event_info", CONTEXT.width))

FAULT_NAMES = [name for name, _, _ in FAULTS.fields]


def pack_cand(cand):
    return CAND.pack(pid=cand["pid"], phi=cand["phi"], eta=cand["eta"], pt=cand["pt"])


def unpack_cand(bits):
    return CAND.unpack(bits, signed=("eta",))


def pack_context(info):
    fields = dict(info)
    fields["flags"] = FLAGS.pack(**info["flags"])
    return CONTEXT.pack(**fields)


def unpack_context(bits):
    info = CONTEXT.unpack(bits)
    info["flags"] = FLAGS.unpack(info["flags"])
    return info

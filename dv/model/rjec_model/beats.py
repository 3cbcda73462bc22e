from .words import bits, to_signed, to_unsigned

# OUTPUT PACKING

FLAG_MISSING_TRAILER = 1 << 0
FLAG_OVER_LENGTH = 1 << 1
FLAG_LENGTH = 1 << 2
FLAG_CRC = 1 << 3
FLAG_BAD_RHO = 1 << 4
FLAG_ETA_CLAMPED = 1 << 5
FLAG_CONFIG_EVENT = 1 << 6


def jet_beat(jet):
    flags = jet["flags"]
    return ((0b01 << 62) | (jet["bin"] << 56) | (int(flags["response_clamped"]) << 55)
            | (int(flags["sub_zero"]) << 54) | (int(flags["overflow"]) << 53)
            | (int(flags["saturated"]) << 52) | (int(flags["eta_clamped"]) << 51)
            | (jet["quality"] << 43) | (jet["index"] << 37) | (jet["phi"] << 27)
            | (to_unsigned(jet["eta"], 11) << 16) | jet["pt_out"])


def end_beat(flags, forwarded, received, event_number, bx):
    return ((0b11 << 62) | (flags << 50) | (forwarded << 43) | (received << 36)
            | (event_number << 12) | bx)


def list_entry(jet):
    return ((1 << 43) | (jet["index"] << 37) | (jet["phi"] << 27)
            | (to_unsigned(jet["eta"], 11) << 16) | jet["pt_out"])


def summary_record(bx, event_number, rho, vertices, received, forwarded, flags, sums, entries):
    word = (bx | (event_number << 12) | (rho << 36) | (vertices << 48) | (received << 56)
            | (forwarded << 63) | (flags << 70) | (int(sums["ht_sat"]) << 77)
            | (int(sums["mhtx_sat"]) << 78) | (int(sums["mhty_sat"]) << 79) | (sums["ht"] << 80)
            | (to_unsigned(sums["mhtx"], 20) << 100) | (to_unsigned(sums["mhty"], 20) << 120)
            | (len(entries) << 140))
    for k, jet in enumerate(entries):
        word |= list_entry(jet) << (144 + 44 * k)
    return word


# OUTPUT DECODING

FLAG_NAMES = ("missing_trailer", "over_length", "length", "crc", "bad_rho", "eta_clamped", "config_event")


def decode_flags(flags):
    return {name: bool(flags >> n & 1) for n, name in enumerate(FLAG_NAMES)}


def decode_jet_beat(tdata):
    return {"kind": bits(tdata, 63, 62), "bin": bits(tdata, 61, 56),
            "response_clamped": bits(tdata, 55, 55), "sub_zero": bits(tdata, 54, 54),
            "overflow": bits(tdata, 53, 53), "saturated": bits(tdata, 52, 52),
            "eta_clamped": bits(tdata, 51, 51), "quality": bits(tdata, 50, 43),
            "index": bits(tdata, 42, 37), "phi": bits(tdata, 36, 27),
            "eta": to_signed(bits(tdata, 26, 16), 11), "pt_out": bits(tdata, 15, 0)}


def decode_end_beat(tdata):
    return {"kind": bits(tdata, 63, 62), "zero": bits(tdata, 61, 57), "flags": bits(tdata, 56, 50),
            "forwarded": bits(tdata, 49, 43), "received": bits(tdata, 42, 36),
            "event_number": bits(tdata, 35, 12), "bx": bits(tdata, 11, 0)}


def decode_list_entry(entry):
    return {"pt_out": bits(entry, 15, 0), "eta": to_signed(bits(entry, 26, 16), 11),
            "phi": bits(entry, 36, 27), "index": bits(entry, 42, 37), "valid": bits(entry, 43, 43)}


def decode_summary(tdata):
    return {"bx": bits(tdata, 11, 0), "event_number": bits(tdata, 35, 12), "rho": bits(tdata, 47, 36),
            "vertices": bits(tdata, 55, 48), "received": bits(tdata, 62, 56),
            "forwarded": bits(tdata, 69, 63), "flags": bits(tdata, 76, 70),
            "ht_sat": bits(tdata, 77, 77), "mhtx_sat": bits(tdata, 78, 78),
            "mhty_sat": bits(tdata, 79, 79), "ht": bits(tdata, 99, 80),
            "mhtx": to_signed(bits(tdata, 119, 100), 20), "mhty": to_signed(bits(tdata, 139, 120), 20),
            "entries": bits(tdata, 143, 140),
            "list": [decode_list_entry(bits(tdata, 144 + 44 * k + 43, 144 + 44 * k)) for k in range(12)],
            "pad": bits(tdata, 767, 672)}

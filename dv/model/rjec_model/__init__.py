from .arithmetic import (bin_search, clamp_eta, correct_jet, event_sums, horner, interpolate_residual,
                         log2_pt, residual_index, round_half_even, segment, sin_cos, subtract_pileup,
                         top_list)
from .beats import (FLAG_BAD_RHO, FLAG_CONFIG_EVENT, FLAG_CRC, FLAG_ETA_CLAMPED, FLAG_LENGTH,
                    FLAG_MISSING_TRAILER, FLAG_NAMES, FLAG_OVER_LENGTH, decode_end_beat, decode_flags,
                    decode_jet_beat, decode_list_entry, decode_summary, end_beat, jet_beat,
                    summary_record)
from .engine import Engine, EventRecord, RunResult
from .floatmodel import FloatModel
from .tables import (COUNT_BAD_RHO, COUNT_CRC, COUNT_ETA_RANGE, COUNT_EVENTS, COUNT_LENGTH,
                     COUNT_MISSING_TRAILER, COUNT_OVER_LENGTH, COUNT_STRAY, ID_VALUE, L, LATENCY_VALUE,
                     MANTISSA, NUM_COUNTERS, S, TRIG, VERSION_VALUE, Config, Tables, counter_address)
from .words import (classify, crc32_words, decode_header, decode_jet, decode_trailer, event_words,
                    header_word, jet_word, trailer_word)

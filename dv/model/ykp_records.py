"""Record words as the report ring holds them."""

import ykp_common as common

FULL = (1 << 64) - 1


def word0(rec_type, cell, sequence, subframe, tag, overflow=0):
    word = rec_type & 0xFF
    word |= (overflow & 1) << 8
    word |= (cell & 1) << 9
    word |= (sequence & 0xFFFF) << 16
    word |= (subframe & 0xFFFF) << 32
    word |= (tag & 0xFF) << 48
    return word


def exp_field(exponent):
    return exponent & 0x3F


def detection(preamble, root_pos, root, timing_advance, peak, exponent, noise):
    word1 = (preamble & 0x3F) | ((root_pos & 0x3F) << 8) | ((root & 0x3FF) << 16) | ((timing_advance & 0xFFFF) << 32)
    word2 = (peak & 0xFFFFFFFF) | (exp_field(exponent) << 32)
    word3 = noise & 0xFFFFFFFF
    return common.REC_DETECTION, [word1, word2, word3]


def summary(status, roots_completed, detections, noise, exponent):
    word1 = (status & 0x7) | ((roots_completed & 0x7F) << 8) | ((detections & 0x7F) << 16)
    word2 = (noise & 0xFFFFFFFF) | (exp_field(exponent) << 32)
    return common.REC_SUMMARY, [word1, word2, 0]


def desc_error(code, index, desc_word0, desc_word1):
    word1 = (code & 0xFF) | ((index & 0xFFFF) << 8)
    return common.REC_DESC_ERROR, [word1, desc_word0 & FULL, desc_word1 & FULL]


def mask_for(rec_type, payload_masks=None):
    """Compared bits: every field the record defines; reserved bits are left free."""
    header = 0xFF | (1 << 8) | (1 << 9) | (0xFFFF << 16) | (0xFFFF << 32) | (0xFF << 48)
    if rec_type == common.REC_DETECTION:
        masks = [0x3F | (0x3F << 8) | (0x3FF << 16) | (0xFFFF << 32), 0xFFFFFFFF | (0x3F << 32), 0xFFFFFFFF]
    elif rec_type == common.REC_SUMMARY:
        masks = [0x7 | (0x7F << 8) | (0x7F << 16), 0xFFFFFFFF | (0x3F << 32), 0]
    else:
        masks = [0xFF | (0xFFFF << 8), FULL, FULL]
    if payload_masks:
        masks = [mask & extra for mask, extra in zip(masks, payload_masks)]
    return [header] + masks


def format_records(records):
    """records: list of dicts with cell, words (4) and optional mask (4) and comment."""
    lines = ["# cell word0 word1 word2 word3"]
    for record in records:
        if record.get("comment"):
            lines.append(f"# {record['comment']}")
        if record.get("mask") is not None:
            lines.append("MASK {} {}".format(record["cell"], " ".join(f"{word & FULL:016x}" for word in record["mask"])))
        lines.append("{} {}".format(record["cell"], " ".join(f"{word & FULL:016x}" for word in record["words"])))
    return lines

"""Report records of the uplink block and the control rules that decide which records a cell produces."""

import ykp_ul_common as common

FULL = (1 << 128) - 1

REC_ITEM = 1
REC_SUMMARY = 2
REC_DESC_ERROR = 3

STATUS_INVALID = 1 << 0
STATUS_READ_ERROR = 1 << 1
STATUS_WRITE_ERROR = 1 << 2
STATUS_EXPIRED = 1 << 3
STATUS_ABORTED = 1 << 4

# outcomes of an item in a run
DONE = "done"
INVALID = "invalid"
EXPIRED = "expired"
ABORTED = "aborted"
DROPPED = "dropped"

# records of a cell that wait in the report queue for their first write
QUEUE_RECORDS = 8


def bits(value, lsb, width):
    return (int(value) & ((1 << width) - 1)) << lsb


def header(rec_type, tag, status, alloc=0, slot=0):
    """Word 0 without the sequence number and overflow flag, which the ring order decides."""
    return bits(rec_type, 16, 8) | bits(tag, 32, 16) | bits(alloc, 48, 4) | bits(slot, 52, 1) | bits(status, 56, 8)


def header_mask():
    return bits(FULL, 0, 16) | bits(FULL, 16, 8) | bits(FULL, 24, 1) | bits(FULL, 32, 16)


def item_record(tag, alloc, slot, status, noise=0, layers=()):
    """layers: (power, offset, gain) per layer below L."""
    words = [header(REC_ITEM, tag, status, alloc, slot), 0, 0, 0]
    if status & (STATUS_INVALID | STATUS_EXPIRED | STATUS_ABORTED):
        return {"words": words, "mask": [FULL] * 4, "kind": "item", "alloc": alloc, "slot": slot}
    words[0] |= bits(noise, 64, 32)
    for layer, (power, offset, gain) in enumerate(layers):
        entry = bits(power, 0, 32) | bits(offset, 32, 16) | bits(gain, 48, 16)
        words[1 + layer // 2] |= entry << (64 * (layer % 2))
    mask = [FULL] * 4
    if status & STATUS_READ_ERROR:
        # the figures of an item whose grid read failed are undefined
        mask = [header_mask() | bits(FULL, 48, 16), 0, 0, FULL]
    return {"words": words, "mask": mask, "kind": "item", "alloc": alloc, "slot": slot}


def summary_record(tag, status, processed, expired, invalid, aborted, index):
    word = header(REC_SUMMARY, tag, status)
    word |= bits(processed, 64, 8) | bits(expired, 72, 8) | bits(invalid, 80, 8) | bits(aborted, 88, 8)
    word |= bits(index, 96, 16)
    return {"words": [word, 0, 0, 0], "mask": [FULL] * 4, "kind": "summary"}


def desc_error_record(tag, index):
    word = header(REC_DESC_ERROR, tag, 1) | bits(index, 96, 16)
    return {"words": [word, 0, 0, 0], "mask": [FULL] * 4, "kind": "desc_error"}


# validity

def descriptor_valid(desc):
    if desc.get("raw") is not None:
        word = common.to_int(desc["raw"])
        grid, stride = word & ((1 << 40) - 1), (word >> 40) & 0xFFFFFF
        table, count, cp = (word >> 64) & ((1 << 40) - 1), (word >> 104) & 0x1F, (word >> 109) & 3
    else:
        grid, stride, table = desc["grid_addr"], desc["stride"], desc["table_addr"]
        count = desc.get("count_field", len(desc["allocations"]))
        cp = desc.get("cp_field", 1 if desc["cp"] == "extended" else 0)
    return (grid % 16 == 0 and stride % 16 == 0 and stride >= common.MIN_STRIDE and table % 64 == 0
            and 1 <= count <= common.MAX_ALLOCS and cp in (0, 1))


def allocation_valid(alloc):
    num_rb, layers, spacing, smooth = alloc["num_rb"], alloc["layers"], alloc["spacing"], alloc["smooth"]
    if not 1 <= num_rb <= common.MAX_RB or not 1 <= layers <= 4:
        return False
    if spacing not in common.SPACINGS or layers > spacing:
        return False
    if smooth % 2 == 0 or not 3 <= smooth <= 15:
        return False
    m = common.RB_SUBCARRIERS * num_rb
    for slot in alloc["slots"]:
        if slot["first_rb"] + num_rb > common.MAX_RB:
            return False
        shifts = slot["shift"][:layers]
        if any(shift > 11 for shift in shifts) or not common.separable(shifts, spacing):
            return False
        if num_rb >= 3 and (slot["root"] == 0 or slot["root"] >= slot["nzc"] or slot["nzc"] < 31 or slot["nzc"] >= m):
            return False
    return all(alloc["out_addr"][layer] % 16 == 0 for layer in range(layers))


# records of a cell

def descriptor_records(desc, index, results, outcomes=None, aborted=False):
    """Records of one descriptor in production order.

    results[(alloc, slot)] holds the item's figures from the fixed-point model. outcomes, by item, is DONE,
    EXPIRED, ABORTED (stopped in the pipeline, counted as issued), DROPPED (not issued when an abort came, counted
    as aborted in the summary) or a status to add
    (STATUS_READ_ERROR, STATUS_WRITE_ERROR); by default every item of a valid allocation is DONE."""
    tag = desc["tag"]
    if not descriptor_valid(desc):
        return [desc_error_record(tag, index)]
    outcomes = outcomes or {}
    records = []
    counts = {"processed": 0, "expired": 0, "invalid": 0, "aborted": 0}
    for alloc_index, slot in common.items_of_desc(desc):
        alloc = desc["allocations"][alloc_index]
        outcome = outcomes.get((alloc_index, slot), DONE)
        if outcome == DROPPED:
            counts["aborted"] += 1
            continue
        if outcome == ABORTED:
            # stopped in the pipeline, so it counts as issued
            counts["processed"] += 1
            records.append(item_record(tag, alloc_index, slot, STATUS_ABORTED))
            continue
        if outcome == EXPIRED:
            counts["expired"] += 1
            records.append(item_record(tag, alloc_index, slot, STATUS_EXPIRED))
            continue
        if not allocation_valid(alloc):
            counts["invalid"] += 1
            records.append(item_record(tag, alloc_index, slot, STATUS_INVALID))
            continue
        counts["processed"] += 1
        status = outcome if isinstance(outcome, int) else 0
        result = results[(alloc_index, slot)]
        entries = [(result["power"][layer], result["offset"][layer], result["gain"][layer])
                   for layer in range(alloc["layers"])]
        records.append(item_record(tag, alloc_index, slot, status, result["noise"], entries))
    status = (STATUS_EXPIRED if counts["expired"] else 0) | (STATUS_ABORTED if aborted else 0)
    records.append(summary_record(tag, status, counts["processed"], counts["expired"], counts["invalid"],
                                  counts["aborted"], index))
    return records


def number(records, first_sequence=0, dropped=(), lost=(), limit=None):
    """Sequence numbers and overflow flags in production order.

    dropped holds the sequence numbers of records dropped for a full report queue. Such a drop flags the next
    record written for the cell, which is the oldest of the QUEUE_RECORDS records waiting in the queue, so an
    earlier-numbered record than the dropped one. lost holds those of records whose write was answered with an
    error, which neither carry a flag nor take a pending one with them, so the flag moves to the next record
    kept. With limit, the ring takes that many records and drops the rest at the head of the queue, as it does
    when software never reads it, and such a drop flags the next record kept after it.

    A write error of the cell while a flag is pending can move the flag to a record rewritten before the one
    found here, which depends on when the responses came. That case is not modelled."""
    sequences = [(first_sequence + offset) & 0xFFFF for offset in range(len(records))]
    kept_count = 0
    state = []
    for sequence in sequences:
        if sequence in dropped:
            state.append("queue")
        elif limit is not None and kept_count >= limit:
            state.append("ring")
        elif sequence in lost:
            state.append("lost")
        else:
            state.append("kept")
            kept_count += 1

    flagged = set()
    entered = []
    for position, kind in enumerate(state):
        if kind == "queue":
            waiting = entered[-QUEUE_RECORDS:]
            if len(waiting) < QUEUE_RECORDS:
                raise ValueError(f"record {sequences[position]} dropped for a full report queue with only "
                                 f"{len(waiting)} records produced ahead of it")
            start = waiting[0]
        else:
            entered.append(position)
            if kind != "ring":
                continue
            start = position + 1
        carrier = next((later for later in range(start, len(state)) if state[later] == "kept"), None)
        if carrier is not None:
            flagged.add(carrier)

    kept = []
    for position, record in enumerate(records):
        if state[position] != "kept":
            continue
        words = list(record["words"])
        words[0] |= bits(sequences[position], 0, 16) | bits(position in flagged, 24, 1)
        kept.append(dict(record, words=words, sequence=sequences[position]))
    return kept


def cell_counters(produced, dropped=(), lost=()):
    """Counter values after a run, from the records that the cell produced."""
    counters = {"CNT_ITEMS": 0, "CNT_DROPPED": len(dropped), "CNT_DESC_ERROR": 0, "CNT_ALLOC_ERROR": 0,
                "CNT_RD_ERROR": 0, "CNT_WR_ERROR": 0, "CNT_RPT_ERROR": len(lost), "CNT_EXPIRED": 0}
    for record in produced:
        status = (record["words"][0] >> 56) & 0xFF
        if record["kind"] == "desc_error":
            counters["CNT_DESC_ERROR"] += 1
        if record["kind"] != "item":
            continue
        if status & STATUS_INVALID:
            counters["CNT_ALLOC_ERROR"] += 1
        elif status & STATUS_EXPIRED:
            counters["CNT_EXPIRED"] += 1
        elif not status & STATUS_ABORTED:
            counters["CNT_ITEMS"] += 1
            counters["CNT_RD_ERROR"] += 1 if status & STATUS_READ_ERROR else 0
            counters["CNT_WR_ERROR"] += 1 if status & STATUS_WRITE_ERROR else 0
    return counters


def error_produced(produced):
    """A record with an error or expiry was produced (interrupt status bit 1)."""
    return any(record["kind"] == "desc_error" or
               (record["kind"] == "item" and (record["words"][0] >> 56) & 0xF) for record in produced)


def format_records(records_by_cell):
    """Expected record file: one line per record, in sequence order per cell."""
    lines = ["# cell word0 word1 word2 word3, then the compared bits of each word"]
    for cell, records in sorted(records_by_cell.items()):
        for record in records:
            words = " ".join(f"{word & FULL:032x}" for word in record["words"])
            mask = " ".join(f"{word & FULL:032x}" for word in record["mask"])
            lines.append(f"{cell} {words} {mask}")
    return lines


def parse_records(lines):
    """Inverse of format_records, {cell: [record]}."""
    records = {}
    for line in lines:
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split()
        if len(fields) != 9:
            raise ValueError(f"cannot parse record line '{line}'")
        words = [int(value, 16) for value in fields[1:5]]
        mask = [int(value, 16) for value in fields[5:9]]
        records.setdefault(int(fields[0]), []).append({"words": words, "mask": mask})
    return records

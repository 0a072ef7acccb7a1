#!/usr/bin/env python3
# ============================================================================
# split.py : cut a generated campaign into part plans
# ============================================================================

import argparse
import os
import sys

# Raw samples read by a slot on either side of it (search half-width plus
# matched-filter half-length, interface specification section 5.1)
READ_MARGIN = 32
SAMPLE_BYTES = 7


class SplitError(Exception):
    pass


def read_lines(folder, name):
    path = os.path.join(folder, name)
    if not os.path.exists(path):
        raise SplitError("no {} in {}".format(name, folder))
    with open(path) as fh:
        return fh.read().splitlines()


def load(folder):
    meta = read_lines(folder, "stream_meta.hex")
    length, segments, wrap_at = (int(w, 16) for w in meta[0].split())
    if wrap_at != 0 or segments != 1 or [int(w, 16) for w in meta[1].split()][0] != 0:
        raise SplitError("plan has counter wraps or interval segments, which a split would move")
    events = read_lines(folder, "events.hex")
    if int(events[0], 16) != 0:
        raise SplitError("plan has stream events, which a split would move")

    # Every sample line is six hex digits and a newline, so a span is a byte range
    with open(os.path.join(folder, "stream.hex"), "rb") as fh:
        stream = fh.read()
    if len(stream) != SAMPLE_BYTES * length:
        raise SplitError("stream.hex holds {} bytes, {} samples expected".format(len(stream), length))

    slots = read_lines(folder, "slots.hex")
    count = int(slots[0], 16)
    fields = [line.split() for line in slots[1:count + 1]]
    if len(fields) != count or any(len(f) != 27 for f in fields):
        raise SplitError("slots.hex is short or has a malformed line")
    payload = {int(line.split()[0], 16): line.split()[1:] for line in read_lines(folder, "payload.hex")
               if line.strip()}
    channel = {int(line.split()[0], 16): line.split()[1:] for line in read_lines(folder, "channel.hex")[1:]
               if line.strip()}
    blocks = read_lines(folder, "blocks.hex")
    block_head = blocks[0]
    block_lines = {int(line.split()[0], 16): line.split()[1:] for line in blocks[1:] if line.strip()}
    for f in fields:
        if any(int(f[0], 16) not in table for table in (payload, channel, block_lines)):
            raise SplitError("slot {} has no payload, channel or block line".format(f[0]))
    return meta, stream, fields, payload, channel, (block_head, block_lines)


def read_span(f):
    start = int(f[1], 16)
    return start - READ_MARGIN, start + 2 * int(f[2], 16) + READ_MARGIN


def check_spans(stream, fields):
    """The part plans keep each slot's read span, so spans must not overlap."""
    spans = sorted(read_span(f) for f in fields)
    if spans[0][0] < 0 or spans[-1][1] > len(stream) // SAMPLE_BYTES:
        raise SplitError("a read span runs past the stream")
    for (_, end), (start, _) in zip(spans, spans[1:]):
        if start < end:
            raise SplitError("read spans overlap, so a split would change the slot spacing")


def esn0_of(f):
    value = int(f[15], 16)
    return (value - 0x10000 if value & 0x8000 else value) / 256.0


def partition(fields, by, parts):
    ordered = sorted(fields, key=lambda f: int(f[1], 16))
    if by == "esn0":
        points = sorted({esn0_of(f) for f in ordered})
        if len(points) != parts:
            raise SplitError("plan has {} Es/N0 points, {} parts asked".format(len(points), parts))
        return [[f for f in ordered if esn0_of(f) == point] for point in points]
    if len(ordered) < parts:
        raise SplitError("plan has {} slots, {} parts asked".format(len(ordered), parts))
    return [ordered[len(ordered) * k // parts:len(ordered) * (k + 1) // parts] for k in range(parts)]


def write_part(folder, meta, stream, all_fields, chosen, payload, channel, blocks):
    os.makedirs(folder, exist_ok=True)

    # Lead and tail samples are read by no slot and come from the whole plan
    first = min(read_span(f)[0] for f in all_fields)
    last = max(read_span(f)[1] for f in all_fields)
    pieces = [stream[:SAMPLE_BYTES * first]]
    position = first
    slot_lines, payload_lines, channel_lines, block_lines = [], [], [], []
    for index, f in enumerate(chosen):
        lo, hi = read_span(f)
        pieces.append(stream[SAMPLE_BYTES * lo:SAMPLE_BYTES * hi])
        old = int(f[0], 16)
        slot_lines.append(" ".join(["{:04x}".format(index), "{:012x}".format(position + READ_MARGIN)] + f[2:]))
        payload_lines.append(" ".join(["{:04x}".format(index)] + payload[old]))
        channel_lines.append(" ".join(["{:04x}".format(index)] + channel[old]))
        block_lines.append(" ".join(["{:04x}".format(index)] + blocks[1][old]))
        position += hi - lo
    pieces.append(stream[SAMPLE_BYTES * last:])
    length = position + len(stream) // SAMPLE_BYTES - last

    with open(os.path.join(folder, "stream.hex"), "wb") as fh:
        fh.write(b"".join(pieces))
    with open(os.path.join(folder, "stream_meta.hex"), "w") as fh:
        fh.write("\n".join(["{:08x} {}".format(length, " ".join(meta[0].split()[1:]))] + meta[1:]) + "\n")
    with open(os.path.join(folder, "slots.hex"), "w") as fh:
        fh.write("{:04x}\n".format(len(chosen)) + "\n".join(slot_lines) + "\n")
    with open(os.path.join(folder, "payload.hex"), "w") as fh:
        fh.write("\n".join(payload_lines) + "\n")
    with open(os.path.join(folder, "channel.hex"), "w") as fh:
        fh.write("{:04x}\n".format(len(chosen)) + "\n".join(channel_lines) + "\n")
    with open(os.path.join(folder, "blocks.hex"), "w") as fh:
        fh.write("{:04x} {}\n".format(len(chosen), blocks[0].split()[1]) + "\n".join(block_lines) + "\n")
    return length


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("gen", help="generated campaign folder, parts go to part<k> inside it")
    parser.add_argument("--by", choices=("esn0", "chunk"), required=True,
                        help="one part per Es/N0 point, or runs of consecutive slots")
    parser.add_argument("--parts", type=int, required=True)
    args = parser.parse_args()

    try:
        meta, stream, fields, payload, channel, blocks = load(args.gen)
        check_spans(stream, fields)
        for k, chosen in enumerate(partition(fields, args.by, args.parts)):
            folder = os.path.join(args.gen, "part{}".format(k))
            length = write_part(folder, meta, stream, fields, chosen, payload, channel, blocks)
            for name in ("events.hex", "mf_coef.hex"):
                with open(os.path.join(args.gen, name)) as source, open(os.path.join(folder, name), "w") as copy:
                    copy.write(source.read())
            with open(os.path.join(folder, "summary.txt"), "w") as fh:
                fh.write("part {} of {} of {}: {} slots, {} samples, Es/N0 {}\n".format(
                    k, args.parts, os.path.basename(os.path.normpath(args.gen)), len(chosen), length,
                    " ".join("{:.2f}".format(p) for p in sorted({esn0_of(f) for f in chosen}))))
    except (SplitError, OSError, ValueError, IndexError) as error:
        print("split {}: {}".format(args.gen, error))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())

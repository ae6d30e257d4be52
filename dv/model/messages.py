"""LLR stream messages and their order"""

from dataclasses import dataclass, field

import numpy as np

TAG_W = 8
ROUND_W = 3
COUNT_W = 8
BEAT_LLRS = 8
COUNT_MAX = (1 << COUNT_W) - 1
ONE_BEAT_QUEUE = 4

# TUSER layout of the LLR stream
USER_FIELDS = (
    ("tag", 0, TAG_W),
    ("round", 8, ROUND_W),
    ("cut", 11, 1),
    ("aborted", 12, 1),
    ("sync_fail", 13, 1),
    ("overrun", 14, 1),
    ("missing", 15, 1),
    ("count", 16, COUNT_W),
)
USER_W = 24
ONE_BEAT_FLAGS = ("aborted", "sync_fail", "overrun")

# TUSER layout of the verdict stream
EXT_FIELDS = (("tag", 0, TAG_W), ("round", 8, ROUND_W), ("pass", 11, 1))

# Statistics flag bits
STAT_FLAGS = ("cut", "aborted", "sync_fail", "overrun", "missing")


@dataclass
class Message:
    tag: int
    round: int = 0
    cut: int = 0
    aborted: int = 0
    sync_fail: int = 0
    overrun: int = 0
    missing: int = 0
    count: int = 1
    beats: list = field(default_factory=list)
    alternatives: list = field(default_factory=list)

    @property
    def one_beat(self):
        return bool(self.aborted or self.sync_fail or self.overrun)

    def user(self):
        return pack_fields(USER_FIELDS, vars(self))


def pack_fields(layout, values):
    word = 0
    for name, lsb, width in layout:
        value = int(values.get(name, 0))
        if value < 0 or value >= (1 << width):
            raise ValueError(f"{name} = {value} does not fit {width} bits")
        word |= value << lsb
    return word


def unpack_fields(layout, word):
    return {name: (word >> lsb) & ((1 << width) - 1) for name, lsb, width in layout}


def pack_beats(l_out, llr_w):
    """Beats of one track's L_out, position 8 b + i in bits [LLR_W i + LLR_W - 1 : LLR_W i]."""
    values = np.asarray(l_out, dtype=np.int64)
    if values.size % BEAT_LLRS:
        raise ValueError("sector length is not a multiple of eight")
    fields = (values & ((1 << llr_w) - 1)).reshape(-1, BEAT_LLRS)
    beats = []
    for row in fields:
        word = 0
        for i, value in enumerate(row):
            word |= int(value) << (llr_w * i)
        beats.append(word)
    return beats


def unpack_beats(beats, llr_w):
    values = []
    for word in beats:
        for i in range(BEAT_LLRS):
            field_value = (word >> (llr_w * i)) & ((1 << llr_w) - 1)
            values.append(field_value - (1 << llr_w) if field_value >> (llr_w - 1) else field_value)
    return np.array(values, dtype=np.int64)


def sector_messages(cfg, sectors):
    """Round-0 messages per track in tag order, one per sector, before any merging.

    Each sector is a dict with tag, kind ('ok', 'abort', 'sync_fail', 'overrun'), missing and,
    for 'ok', l_out [TRACKS][N] and cut.
    """
    per_track = [[] for _ in range(cfg["TRACKS"])]
    for sector in sectors:
        tag = sector["tag"] % (1 << TAG_W)
        for t in range(cfg["TRACKS"]):
            if sector["kind"] == "ok":
                message = Message(tag=tag, cut=int(sector.get("cut", 0)), missing=int(any(sector["missing"])),
                                  beats=pack_beats(sector["l_out"][t], cfg["LLR_W"]))
            else:
                flag = {"abort": "aborted", "sync_fail": "sync_fail", "overrun": "overrun"}[sector["kind"]]
                message = Message(tag=tag, beats=[0], **{flag: 1})
            per_track[t].append(message)
    return per_track


def merge_one_beat(messages, groups):
    """Merge runs of one-beat messages as the design may, for checking a seen stream.

    groups maps the index of a first one-beat message to the number of sectors merged into it.
    """
    result = []
    index = 0
    while index < len(messages):
        count = groups.get(index, 1)
        head = messages[index]
        if count > 1:
            run = messages[index:index + count]
            if len(run) != count or not all(m.one_beat for m in run):
                raise ValueError("merged run holds a data message")
            if any((m.tag - head.tag) % (1 << TAG_W) != k for k, m in enumerate(run)):
                raise ValueError("merged tags do not follow each other")
            if count > COUNT_MAX:
                raise ValueError("merged count exceeds its field")
            merged = Message(tag=head.tag, count=count, beats=[0])
            for name in ONE_BEAT_FLAGS:
                setattr(merged, name, int(any(getattr(m, name) for m in run)))
            result.append(merged)
        else:
            result.append(head)
        index += count
    return result


def check_accounting(messages):
    """Every tag covered once and in order by round-0 messages; returns the covered tags."""
    tags = []
    for message in messages:
        if message.round:
            continue
        tags.extend((message.tag + k) % (1 << TAG_W) for k in range(message.count))
    for previous, current in zip(tags, tags[1:]):
        if (current - previous) % (1 << TAG_W) != 1:
            raise ValueError(f"tag {current} follows {previous}")
    return tags


def write_expected(path, messages):
    """Expected file of one track: a header per message, then one TDATA word a line.

    Round-0 and one-beat messages are checked in file order and retry rounds by tag and round. A
    message's alternatives follow it as A headers, and any one of them may be seen in its place. The
    string "reset" marks where the design is reset, and the messages before it may be cut short.
    """
    with open(path, "w") as handle:
        for message in messages:
            if message == "reset":
                handle.write("R\n")
                continue
            for kind, choice in [("M", message)] + [("A", alt) for alt in message.alternatives]:
                handle.write(f"{kind} {choice.user():06x} {len(choice.beats)}\n")
                for word in choice.beats:
                    handle.write(f"{word:x}\n")


def write_verdicts(path, verdicts):
    """Verdict script of one track: a header per verdict, then one TDATA word a line.

    A verdict is sent once the message (trigger tag, trigger round) has left on the track, and not
    before the clock not_before. The trigger is the verdict's own message unless given. A verdict marked
    after_reset (header R) is offered instead in the first clock after a reset in mid-traffic.
    """
    with open(path, "w") as handle:
        for verdict in verdicts:
            beats = verdict.get("beats", [0])
            tag, round_ = verdict["tag"], verdict.get("round", 0)
            trigger = verdict.get("trigger", (tag, round_))
            kind = "R" if verdict.get("after_reset") else "V"
            handle.write(f"{kind} {trigger[0]:x} {trigger[1]:x} {tag:x} {round_:x} {int(verdict['pass']):x} "
                         f"{len(beats)} {int(verdict.get('not_before', 0))}\n")
            for word in beats:
                handle.write(f"{word:x}\n")


def stat_words(cfg, tag, flags, passes=0, erasures=0, skew=(), err_energy=0, sig_energy=0):
    """STAT_INFO to STAT_SIG of one record."""
    info = (tag & 0xFF) | (sum(1 << STAT_FLAGS.index(name) for name in flags) << 8) | (passes & 0xF) << 16
    skew_word = 0
    for r, value in enumerate(skew):
        skew_word |= (int(value) & 0xFF) << (8 * r)
    return [info, min(int(erasures), 0xFFFF), skew_word, min(int(err_energy), 0xFFFFFFFF),
            min(int(sig_energy), 0xFFFFFFFF)]


def write_stats(path, groups):
    """Expected statistics records, each group a list of candidate records of which one must be read."""
    with open(path, "w") as handle:
        for number, candidates in enumerate(groups):
            for words in candidates:
                handle.write(f"{number} " + " ".join(f"{word:08x}" for word in words) + "\n")

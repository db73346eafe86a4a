#!/usr/bin/env python3
# =============================================================================
# fu_vtx_check.py
# Compares a vertex finder simulation log with the model
# =============================================================================

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(1, os.path.join(HERE, "..", "..", "model"))

import fu_block_check  # noqa: E402
from fu_block_check import BlockChecker, BlockLogReader  # noqa: E402
from fu_log_check import replay_lines  # noqa: E402
from fu_vtx_model import FLAG_NAMES, REGISTER_NAMES, Sizes, VtxModel  # noqa: E402

SIZE_KEYS = {"TRACK_LINKS": "track_links", "LINK_TRACKS": "link_tracks", "OUTPUT_LINKS": "output_links"}


# -----------------------------------------------------------------------------
# Replay
# -----------------------------------------------------------------------------

def flag_text(flags):
    return fu_block_check.flag_text(FLAG_NAMES, flags)


def register_name(address):
    return REGISTER_NAMES.get(address, "%04x" % address)


class Checker(BlockChecker):
    apb_taken = "decided"

    def __init__(self, cycles, config):
        BlockChecker.__init__(self, cycles, config, Sizes(), SIZE_KEYS)
        self.model = VtxModel(self.sizes)

    @staticmethod
    def register_name(address):
        return register_name(address)

    def compare_outputs(self, cycle, entry, expected):
        seen = entry.outputs
        for link in range(self.sizes.output_links):
            want = expected.get(link)
            got = seen.get(link)
            if want is None and got is None:
                continue
            if want is None:
                self.fail(None, "cycle %d: output link %d word %016x tlast %d, none expected"
                          % (cycle, link, got[0], got[1]))
                continue
            data, last, record = want
            self.words_checked += 1
            if got is None:
                self.fail(record, "cycle %d: output link %d has no word, expected %016x tlast %d"
                          % (cycle, link, data, last))
            elif got != (data, last):
                self.fail(record, "cycle %d: output link %d seen %016x tlast %d, expected %016x tlast %d%s"
                          % (cycle, link, got[0], got[1], data, last, self.explain(got[0], data, last)))
        for link in seen:
            if link >= self.sizes.output_links:
                self.fail(None, "cycle %d: word on output link %d beyond OUTPUT_LINKS" % (cycle, link))

    @staticmethod
    def explain(seen, expected, last):
        if last:
            return " (vertex z0_0 %d valid0 %d z0_1 %d valid1 %d, expected z0_0 %d valid0 %d z0_1 %d valid1 %d)" % (
                signed10(seen), (seen >> 10) & 1, signed10(seen >> 16), (seen >> 26) & 1,
                signed10(expected), (expected >> 10) & 1, signed10(expected >> 16), (expected >> 26) & 1)
        return " (header id %04x mode %d flags %s sum0 %d sum1 %d, expected id %04x mode %d flags %s sum0 %d sum1 %d)" % (
            seen & 0xFFFF, (seen >> 16) & 3, flag_text((seen >> 18) & 0x3F), (seen >> 24) & 0x7FFFF,
            (seen >> 43) & 0x7FFFF, expected & 0xFFFF, (expected >> 16) & 3, flag_text((expected >> 18) & 0x3F),
            (expected >> 24) & 0x7FFFF, (expected >> 43) & 0x7FFFF)

    def emitted_text(self, record):
        return "emitted flags %s" % flag_text(record.flags)


def check_lines(handle):
    return replay_lines(handle, BlockLogReader(), Checker)


def signed10(value):
    value &= 0x3FF
    return value - 1024 if value & 0x200 else value


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

def main(argv=None):
    return fu_block_check.main("Check a vertex finder simulation log against the model", check_lines, argv)


if __name__ == "__main__":
    sys.exit(main())

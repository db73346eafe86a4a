#!/usr/bin/env python3
# =============================================================================
# fu_jet_check.py
# Compares a jet engine simulation log with the model
# =============================================================================

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(1, os.path.join(HERE, "..", "..", "model"))

import fu_block_check  # noqa: E402
from fu_block_check import BlockChecker, BlockLogReader  # noqa: E402
from fu_log_check import BIT, HEX16, replay_lines  # noqa: E402
from fu_jet_model import (FLAG_NAMES, LATENCY, RESET_RELEASE_EDGES, JetModel, Sizes, register_name,  # noqa: E402
                          signed)

SIZE_KEYS = {"REGIONS": "regions", "KEPT": "kept"}

# rst_n is low from before the first edge, and the flops hold power-on values
# until it has passed both synchronizer stages, so the outputs are defined
# from cycle 2.
POWER_ON_CYCLES = RESET_RELEASE_EDGES


# -----------------------------------------------------------------------------
# Log parsing
# -----------------------------------------------------------------------------

class JetLogReader(BlockLogReader):
    def __init__(self):
        BlockLogReader.__init__(self)
        self.config_seen = False

    def parse_out(self, fields):
        # The result link is link 0, written with or without its number
        if len(fields) == 3 and fields[0] == "0":
            fields = fields[1:]
        if len(fields) != 2 or not HEX16.match(fields[0]) or fields[1] not in BIT:
            return None
        return 0, int(fields[0], 16), int(fields[1])

    def parse_fields(self, kind, fields):
        value = BlockLogReader.parse_fields(self, kind, fields)
        if kind == "CONFIG" and value is not None:
            self.config_seen = True
        return value

    def finish(self):
        BlockLogReader.finish(self)
        if not self.config_seen:
            self.errors.append("no CONFIG line")
        else:
            for key in SIZE_KEYS:
                if key not in self.config:
                    self.errors.append("CONFIG line without %s" % key)
                elif not self.config[key].isdigit():
                    self.errors.append("CONFIG %s=%s is not a number" % (key, self.config[key]))


# -----------------------------------------------------------------------------
# Replay
# -----------------------------------------------------------------------------

def flag_text(flags):
    return fu_block_check.flag_text(FLAG_NAMES, flags)


def word_text(word, index):
    """Fields of a result word, index being its place in the frame."""
    if word >> 63:
        return "header id %04x jets %d flags %s kept %d" % (word & 0xFFFF, (word >> 16) & 0xF,
                                                             flag_text((word >> 20) & 0xFF), (word >> 28) & 0xFF)
    if index in (1, 2):
        return "%s %d angle %d %s %d" % ("met" if index == 1 else "mht", word & 0xFFFF, (word >> 16) & 0x7FF,
                                         "scalar" if index == 1 else "ht", (word >> 32) & 0xFFFF)
    return "jet pt %d eta %d phi %d constituents %d seed %d" % (
        word & 0xFFFF, signed(word >> 16, 12), (word >> 28) & 0x7FF, (word >> 39) & 0xFF, (word >> 47) & 0xF)


class Checker(BlockChecker):
    apb_taken = "sampled"

    def __init__(self, cycles, config):
        config = {key: value for key, value in config.items() if key not in SIZE_KEYS or value.isdigit()}
        BlockChecker.__init__(self, cycles, config, Sizes(), SIZE_KEYS)
        self.model = JetModel(self.sizes)

    @staticmethod
    def register_name(address):
        return register_name(address)

    def check_cycle(self, cycle, entry):
        # The outputs rest on a power-on reset sampled low at the first edges
        if cycle < POWER_ON_CYCLES:
            reset = self.reset if entry.reset is None else entry.reset
            if reset != 0:
                self.fail(None, "cycle %d: rst_n high before the power-on reset has reached the flops, which takes "
                          "%d edges" % (cycle, POWER_ON_CYCLES))
            if entry.words:
                self.fail(None, "cycle %d: region word before the power-on reset has reached the flops" % cycle)
            if entry.apb is not None:
                self.fail(None, "apb cycle %d: transfer completed before the power-on reset has reached the flops"
                          % (cycle + 1))
        BlockChecker.check_cycle(self, cycle, entry)

    def check_inputs(self, cycle, entry):
        for link in entry.words:
            if link >= self.sizes.regions:
                self.fail(None, "cycle %d: word on region link %d beyond REGIONS" % (cycle, link))

    def compare_outputs(self, cycle, entry, expected):
        # The region drivers present a word only while region_tready is high
        if entry.words and not self.model.active_logic(cycle):
            self.fail(None, "cycle %d: region word taken while region_tready must be low (reset)" % cycle)
        got = entry.outputs.get(0)
        if expected is None and got is None:
            return
        if expected is None:
            self.fail(None, "cycle %d: result word %016x tlast %d, none expected (%s)"
                      % (cycle, got[0], got[1], word_text(got[0], 3)))
            return
        data, last, record = expected
        index = cycle - (record.close + LATENCY - len(record.words) + 1)
        self.words_checked += 1
        if got is None:
            self.fail(record, "cycle %d: no result word, expected %016x tlast %d (%s)"
                      % (cycle, data, last, word_text(data, index)))
        elif got != (data, last):
            self.fail(record, "cycle %d: seen %016x tlast %d (%s), expected %016x tlast %d (%s)"
                      % (cycle, got[0], got[1], word_text(got[0], index), data, last, word_text(data, index)))

    def emitted_text(self, record):
        return "emitted jets %d flags %s" % (len(record.result.jets), flag_text(record.flags))


def check_lines(handle):
    return replay_lines(handle, JetLogReader(), Checker)


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

def main(argv=None):
    return fu_block_check.main("Check a jet engine simulation log against the model", check_lines, argv)


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# =============================================================================
# test_log_check.py
# Log reader self-tests for the model checkers and accuracy runs
# =============================================================================

import contextlib
import io
import os
import sys
import tempfile
import unittest

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, here)
sys.path.insert(0, os.path.join(here, "..", "vtx", "model"))
sys.path.insert(0, os.path.join(here, "..", "accuracy"))
sys.path.insert(0, os.path.join(here, "..", "vtx", "accuracy"))

import accuracy  # noqa: E402
import fu_check  # noqa: E402
import fu_vtx_check  # noqa: E402
import vtx_accuracy  # noqa: E402

# Line 2 holds bytes that are not UTF-8.
LOG = b"0 CONFIG SEED=1\n1 \xff\xfe RESET 0\n2 END\n"
MESSAGE = "FAIL line 2: not UTF-8 text"


# -----------------------------------------------------------------------------
# Log that is not UTF-8
# -----------------------------------------------------------------------------
class NotUtf8Test(unittest.TestCase):

    def run_checker(self, main, arguments, stdin=None):
        output = io.StringIO()
        saved = sys.stdin
        if stdin is not None:
            sys.stdin = io.TextIOWrapper(io.BytesIO(stdin))
        try:
            with contextlib.redirect_stdout(output):
                status = main(arguments)
        finally:
            sys.stdin = saved
        return status, output.getvalue()

    def check_failure(self, status, text):
        self.assertEqual(status, 1)
        self.assertIn(MESSAGE, text)
        self.assertRegex(text, r"check: \d+ passed, [1-9]\d* failed")

    def test_correlator_file(self):
        with tempfile.TemporaryDirectory() as folder:
            path = os.path.join(folder, "sim.log")
            with open(path, "wb") as handle:
                handle.write(LOG)
            status, text = self.run_checker(fu_check.main, [path, "--expect-events", "0"])
        self.check_failure(status, text)

    def test_correlator_stdin(self):
        status, text = self.run_checker(fu_check.main, ["-", "--expect-events", "0"], LOG)
        self.check_failure(status, text)

    def test_vertex_file(self):
        with tempfile.TemporaryDirectory() as folder:
            path = os.path.join(folder, "sim.log")
            with open(path, "wb") as handle:
                handle.write(LOG)
            status, text = self.run_checker(fu_vtx_check.main, [path])
        self.check_failure(status, text)

    def test_vertex_stdin(self):
        status, text = self.run_checker(fu_vtx_check.main, ["-"], LOG)
        self.check_failure(status, text)


# -----------------------------------------------------------------------------
# Accuracy log readers
# -----------------------------------------------------------------------------
class AccuracyLogTest(unittest.TestCase):
    """Line 2 is not UTF-8 and line 3 is an OUT line whose word is not hex."""

    def read(self, function, log):
        with tempfile.TemporaryDirectory() as folder:
            path = os.path.join(folder, "sim.log")
            with open(path, "wb") as handle:
                handle.write(log)
            return function(path)

    def test_correlator(self):
        log = b"0 CONFIG SEED=1\n1 \xff\xfe OUT 0\n2 OUT zzzzzzzzzzzzzzzz 1\n3 END\n"
        events, problems = self.read(accuracy.emitted_neutrals, log)
        self.assertEqual(events, {})
        self.assertTrue(problems[0].startswith("line 2: not UTF-8 text"), problems)
        self.assertIn("line 3 unparsed", problems)

    def test_vertex(self):
        log = b"0 CONFIG SEED=1\n1 \xff\xfe OUT 0\n2 OUT 0 zzzzzzzzzzzzzzzz 1\n3 END\n"
        frames, problems = self.read(vtx_accuracy.read_frames, log)
        self.assertEqual(frames, {})
        self.assertTrue(problems[0].startswith("line 2: not UTF-8 text"), problems)
        self.assertTrue(problems[1].startswith("line 3: unparsed"), problems)


if __name__ == "__main__":
    unittest.main()

#!/usr/bin/env python3
"""Stimulus of the uart_stream system test: one noisy impulse pair for loran_delay.

Writes tests/cases/uart_stream/us_system.hex and .plan with the top-level stimulus builder
of tests/model (same formats); the reference model turns the plan into expected values.
Fixed seed; run from the repository root: python3 tests/uart_stream/gen_system_case.py
"""
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
import gen_cases as gc  # noqa: E402

DELAY = -41


def main():
    gc.CASES_DIR = os.path.join(HERE, "..", "cases", "uart_stream")
    gc.HEADER = ("made by tests/uart_stream/gen_system_case.py (fixed seed); remake with "
                 "python3 tests/uart_stream/gen_system_case.py")
    builder = gc.Builder("us_system", 901)
    result, _ = builder.impulse_case(delay=DELAY, pretrig=300, window=512)
    if result["lag"] != DELAY:
        raise SystemExit(f"model lag {result['lag']} is not the generated delay {DELAY}")
    gc.write_test(builder)
    return 0


if __name__ == "__main__":
    sys.exit(main())

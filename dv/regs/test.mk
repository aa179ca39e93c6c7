# Register header tests

TESTS += regs_header

regs_header_CMD = python3 dv/regs/check_header.py

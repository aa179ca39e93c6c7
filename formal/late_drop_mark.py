#!/usr/bin/env python3
"""Copy the job manager with the drop mark a cycle late, as it was before the fix.

This is a deliberate test bug: the copy marks an entry only from the queue's
registered failed position, so a job at or above a failed position can still
start in the cycle after the failed answer. The product RTL is never changed.
"""

import argparse
import pathlib
import re
import sys

MANAGER = "hnl_job_mgr.sv"
MARK = re.compile(r"ent_drop_nxt\[e\] = \(ret_valid && ret_entry == JOB_ID_W'\(e\)\) \? ret_drop\s*"
                  r": placed && \(above_failed \|\| above_answer\);")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True, help="folder for the faulty copy")
    parser.add_argument("--list", required=True, help="file list to write")
    parser.add_argument("source_list", help="file list of the stripped RTL")
    args = parser.parse_args()

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    names = pathlib.Path(args.source_list).read_text().split()
    managers = [name for name in names if pathlib.Path(name).name == MANAGER]
    if len(managers) != 1:
        sys.exit(f"late_drop_mark: {MANAGER} is not in {args.source_list} once")

    # Mark from the registered failure only
    text, count = MARK.subn("ent_drop_nxt[e] = placed && above_failed;",
                            pathlib.Path(managers[0]).read_text())
    if count != 1:
        sys.exit(f"late_drop_mark: the drop mark was not found in {MANAGER}")
    target = out / MANAGER
    target.write_text(text)

    # Same list, with the copy in place of the job manager
    listed = [str(target.resolve()) if name == managers[0] else name for name in names]
    pathlib.Path(args.list).write_text("\n".join(listed) + "\n")
    print(f"late_drop_mark: {target}: drop mark taken from the registered failure only")


if __name__ == "__main__":
    main()

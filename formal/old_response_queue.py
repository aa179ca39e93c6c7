#!/usr/bin/env python3
"""Copy the write client with its bus response queue sized by the writes in flight.

This is a deliberate test bug: the response queue of the copy is as deep as the
bus allows writes in flight, as it was before the fix, so that the proofs can show
the overflow it allows. The product RTL is never changed.
"""

import argparse
import pathlib
import re
import sys

CLIENT = "hnl_dma_wr_client.sv"
QUEUE = re.compile(r"(\.DEPTH\()WR_RESP_DEPTH(\),\s*\.WIDTH\(1\)\s*\)\s*u_b_fifo\b)")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True, help="folder for the faulty copy")
    parser.add_argument("--list", required=True, help="file list to write")
    parser.add_argument("source_list", help="file list of the stripped RTL")
    args = parser.parse_args()

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    names = pathlib.Path(args.source_list).read_text().split()
    clients = [name for name in names if pathlib.Path(name).name == CLIENT]
    if len(clients) != 1:
        sys.exit(f"old_response_queue: {CLIENT} is not in {args.source_list} once")

    # Size the response queue by the writes in flight
    text, count = QUEUE.subn(r"\1AXI_MAX_WRITES\2", pathlib.Path(clients[0]).read_text())
    if count != 1:
        sys.exit(f"old_response_queue: the response queue's depth was not found in {CLIENT}")
    target = out / CLIENT
    target.write_text(text)

    # Same list, with the copy in place of the client
    listed = [str(target.resolve()) if name == clients[0] else name for name in names]
    pathlib.Path(args.list).write_text("\n".join(listed) + "\n")
    print(f"old_response_queue: {target}: response queue sized by AXI_MAX_WRITES")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
# Feed case sets on a netlist build
"""Usage: gls_feed.py BINARY CASE_DIR SEED

Runs every case set of the reduced feed_unit test on a testbench already built
against the mld_feed and mld_cse netlists, and checks each stream against the
reference model of dv/feed/run_feed.py.
"""
import os
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), '..'))
sys.path.insert(0, os.path.join(ROOT, 'dv', 'feed'))
import run_feed  # noqa: E402


def main():
    binary, case_dir, seed = sys.argv[1], sys.argv[2], sys.argv[3]

    # Point the script at the netlist build instead of building the RTL
    os.makedirs(case_dir, exist_ok=True)
    link = os.path.join(case_dir, 'Vmld_feed_tb')
    if os.path.lexists(link):
        os.remove(link)
    os.symlink(os.path.abspath(binary), link)
    configure = run_feed.configure

    def configure_netlist(size):
        configure(size)
        run_feed.BUILD = os.path.abspath(case_dir)

    run_feed.configure = configure_netlist
    run_feed.build_sim = lambda: print('[feed] using the netlist testbench', binary, flush=True)

    # Allow each case set the whole run time, as the netlist runs far slower
    run_feed.TIME_LIMIT = int(os.environ.get('GLS_TIMEOUT', '3600'))

    sys.argv = [sys.argv[0], seed, 'reduced']
    return run_feed.main()


if __name__ == '__main__':
    sys.exit(main())

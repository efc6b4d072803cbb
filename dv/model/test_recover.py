#!/usr/bin/env python3
"""Recovery decision cases"""
import ctypes
import os
import sys

VC_PASS, VC_DATAEXC, VC_LOCATED, VC_UNLOC = 0, 1, 2, 3
ACT_RELEASE, ACT_RETRY, ACT_FATAL = 0, 1, 2
ACT_NAMES = ["release", "retry", "fatal"]
VRD_CLASS, VRD_ROLE_FAIL_LO, VRD_OBS_FAIL_LO, VRD_OBS_EVAL_LO, VRD_MIR_FAIL = 0, 1, 3, 5, 13
PCOLS = 35

FAILURES = []


class Recovery:
    def __init__(self, path):
        self.lib = ctypes.CDLL(os.path.abspath(path))
        self.lib.mld_model_recover.restype = ctypes.c_int
        self.lib.mld_model_recover.argtypes = [ctypes.c_int, ctypes.POINTER(ctypes.c_uint), ctypes.c_int,
                                               ctypes.POINTER(ctypes.c_uint), ctypes.POINTER(ctypes.c_uint)]
        self.state = (ctypes.c_uint * 10)()

    def reset(self, fmap=0):
        for i in range(10):
            self.state[i] = 0
        self.state[0] = fmap & 0xFFFFFFFF
        self.state[1] = fmap >> 32

    def fmap(self):
        return self.state[0] | self.state[1] << 32

    def decide(self, attempt, cls, role_fail=0, obs_fail=0, obs_eval=0, mirror=0):
        verdict = (ctypes.c_uint * 16)()
        nxt = (ctypes.c_uint * 8)()
        verdict[VRD_CLASS] = cls
        verdict[VRD_ROLE_FAIL_LO] = role_fail & 0xFFFFFFFF
        verdict[VRD_ROLE_FAIL_LO + 1] = role_fail >> 32
        verdict[VRD_OBS_FAIL_LO] = obs_fail & 0xFFFFFFFF
        verdict[VRD_OBS_FAIL_LO + 1] = obs_fail >> 32
        verdict[VRD_OBS_EVAL_LO] = obs_eval & 0xFFFFFFFF
        verdict[VRD_OBS_EVAL_LO + 1] = obs_eval >> 32
        verdict[VRD_MIR_FAIL] = mirror
        action = self.lib.mld_model_recover(PCOLS, self.state, attempt, verdict, nxt)
        witness = nxt[0] | nxt[1] << 32
        commit = nxt[2] | nxt[3] << 32
        self.next_attempt = nxt[5]
        self.own_map = nxt[6] | nxt[7] << 32
        return action, witness, commit, nxt[4]


def check(name, seen, expected):
    status = "ok" if seen == expected else "FAIL"
    print("    %-58s %s" % (name, status))
    if seen != expected:
        FAILURES.append("%s: seen %s, expected %s" % (name, seen, expected))


def bit(p):
    return 1 << p


def own_map_cases(rec):
    """Diagnoses that would narrow the map run again on the failed run's map"""
    committed = bit(6)
    print("[recover] own-map witness run of a narrowing diagnosis")
    rec.reset(committed)
    action, witness, commit, _ = rec.decide(0, VC_LOCATED, role_fail=bit(8))
    check("one committed, column 8 located: own-map witness run",
          (ACT_NAMES[action], witness, rec.own_map, rec.next_attempt, commit, rec.fmap()),
          ("retry", 0, bit(8), 1, 0, committed))
    action, witness, commit, transient = rec.decide(1, VC_LOCATED, role_fail=bit(8))
    check("column 8 fails its role again: committed, not stored",
          (ACT_NAMES[action], witness, rec.own_map, commit, transient, rec.fmap()),
          ("retry", 0, 0, bit(8), 0, committed | bit(8)))
    check("  and the tile runs again at ATT 2", rec.next_attempt, 2)
    action, _, commit, transient = rec.decide(2, VC_PASS)
    check("run on the new map passes: release, no transient", (ACT_NAMES[action], commit, transient),
          ("release", 0, 0))
    action, _, _, transient = rec.decide(2, VC_PASS)
    check("its tail run at ATT 2 passes: no transient", (ACT_NAMES[action], transient), ("release", 0))

    rec.reset(committed)
    rec.decide(0, VC_LOCATED, role_fail=bit(8))
    action, _, commit, transient = rec.decide(1, VC_PASS)
    check("own-map witness run passes: release, one transient, map kept",
          (ACT_NAMES[action], commit, transient, rec.fmap()), ("release", 0, 1, committed))

    rec.reset(committed)
    rec.decide(0, VC_LOCATED, role_fail=bit(8))
    action, _, commit, transient = rec.decide(1, VC_DATAEXC)
    check("own-map witness run with data exception: committed, not released",
          (ACT_NAMES[action], commit, transient, rec.next_attempt, rec.fmap()),
          ("retry", bit(8), 0, 2, committed | bit(8)))

    rec.reset(committed)
    rec.decide(0, VC_LOCATED, role_fail=bit(8))
    action, _, commit, transient = rec.decide(1, VC_UNLOC)
    check("own-map witness run unlocated: committed, ATT 2", (ACT_NAMES[action], commit, transient, rec.next_attempt),
          ("retry", bit(8), 0, 2))
    check("  the run at ATT 2 fails: fatal", ACT_NAMES[rec.decide(2, VC_UNLOC)[0]], "fatal")

    rec.reset()
    action, witness, _, _ = rec.decide(0, VC_LOCATED, role_fail=bit(11) | bit(12))
    check("two new columns, empty map: own-map witness run", (ACT_NAMES[action], witness, rec.own_map),
          ("retry", 0, bit(11) | bit(12)))
    action, _, commit, transient = rec.decide(1, VC_LOCATED, role_fail=bit(12))
    check("one fails again, one passes: commit one, one transient",
          (ACT_NAMES[action], commit, transient, rec.fmap(), rec.next_attempt), ("retry", bit(12), 1, bit(12), 2))

    # A failure outside F is decided as a second run after the commits
    rec.reset(committed)
    rec.decide(0, VC_LOCATED, role_fail=bit(8))
    action, witness, commit, transient = rec.decide(1, VC_LOCATED, role_fail=bit(8) | bit(2))
    check("F fails again and a new column 2: commit F, third-column witness run",
          (ACT_NAMES[action], commit, transient, witness, rec.own_map, rec.fmap(), rec.next_attempt),
          ("retry", bit(8), 0, 0, 0, committed | bit(8), 2))
    check("  that run located on column 2: fatal", ACT_NAMES[rec.decide(2, VC_LOCATED, role_fail=bit(2))[0]], "fatal")

    rec.reset(committed)
    rec.decide(0, VC_LOCATED, role_fail=bit(8))
    action, witness, commit, transient = rec.decide(1, VC_LOCATED, role_fail=bit(2))
    check("F passes, new column 2: F cleared, own-map witness run for column 2",
          (ACT_NAMES[action], commit, transient, witness, rec.own_map, rec.fmap(), rec.next_attempt),
          ("retry", 0, 1, 0, bit(2), committed, 2))
    action, _, commit, _ = rec.decide(2, VC_LOCATED, role_fail=bit(2))
    check("  column 2 fails again at ATT 2: committed, run again at ATT 2",
          (ACT_NAMES[action], commit, rec.next_attempt), ("retry", bit(2), 2))

    # An own-map witness run that is itself the third run
    rec.reset(committed)
    rec.decide(0, VC_UNLOC)
    action, _, _, _ = rec.decide(1, VC_LOCATED, role_fail=bit(8))
    check("second run located on column 8: own-map witness run at ATT 2",
          (ACT_NAMES[action], rec.own_map, rec.next_attempt), ("retry", bit(8), 2))
    action, _, commit, _ = rec.decide(2, VC_LOCATED, role_fail=bit(8))
    check("  fails on column 8 again: committed, run again with ATT 2",
          (ACT_NAMES[action], commit, rec.next_attempt), ("retry", bit(8), 2))
    action, _, _, transient = rec.decide(2, VC_PASS)
    check("  that run passes: release, no transient", (ACT_NAMES[action], transient), ("release", 0))

    rec.reset(committed)
    rec.decide(0, VC_UNLOC)
    rec.decide(1, VC_LOCATED, role_fail=bit(8))
    action, _, commit, _ = rec.decide(2, VC_LOCATED, role_fail=bit(8) | bit(3))
    check("  located on a new column as the third run: fatal after the commit",
          (ACT_NAMES[action], commit, rec.fmap()), ("fatal", bit(8), committed | bit(8)))


def main():
    rec = Recovery(sys.argv[1] if len(sys.argv) > 1 else "../../build/model/libmld_model.so")

    # Run a witness that fails again, passes, or cannot be checked
    print("[recover] witness outcomes")
    rec.reset()
    action, witness, _, _ = rec.decide(0, VC_LOCATED, role_fail=bit(4))
    check("located column 4: retry", ACT_NAMES[action], "retry")
    check("located column 4: witness set", witness, bit(4))
    action, _, commit, transient = rec.decide(1, VC_PASS, obs_fail=bit(4), obs_eval=bit(4))
    check("witness fails again: release", ACT_NAMES[action], "release")
    check("witness fails again: committed", (commit, transient, rec.fmap()), (bit(4), 0, bit(4)))

    rec.reset()
    rec.decide(0, VC_LOCATED, role_fail=bit(7))
    action, _, commit, transient = rec.decide(1, VC_PASS, obs_eval=bit(7))
    check("witness passes: release", ACT_NAMES[action], "release")
    check("witness passes: transient, map unchanged", (commit, transient, rec.fmap()), (0, 1, 0))

    rec.reset()
    rec.decide(0, VC_LOCATED, role_fail=bit(9))
    action, _, commit, transient = rec.decide(1, VC_DATAEXC)
    check("witness not evaluable: release", ACT_NAMES[action], "release")
    check("witness not evaluable: committed as permanent", (commit, transient, rec.fmap()), (bit(9), 0, bit(9)))

    # Run the would-be third column on the current map first
    print("[recover] a new column beside two committed ones")
    committed = bit(3) | bit(20)
    rec.reset(committed)
    action, witness, commit, _ = rec.decide(0, VC_LOCATED, role_fail=bit(8))
    check("third column located: retry on the same map", (ACT_NAMES[action], witness, commit, rec.fmap()),
          ("retry", 0, 0, committed))
    action, _, commit, transient = rec.decide(1, VC_PASS)
    check("its rerun passes: release as transient", (ACT_NAMES[action], commit, transient, rec.fmap()),
          ("release", 0, 1, committed))

    rec.reset(committed)
    rec.decide(0, VC_LOCATED, role_fail=bit(8))
    action, _, commit, _ = rec.decide(1, VC_LOCATED, role_fail=bit(8))
    check("its rerun fails located: fatal, map unchanged", (ACT_NAMES[action], commit, rec.fmap()),
          ("fatal", 0, committed))

    rec.reset(committed)
    rec.decide(0, VC_LOCATED, role_fail=bit(8))
    action, _, _, _ = rec.decide(1, VC_UNLOC)
    check("its rerun fails unlocated: fatal", ACT_NAMES[action], "fatal")

    rec.reset(committed)
    rec.decide(0, VC_LOCATED, role_fail=bit(8))
    action, witness, _, _ = rec.decide(1, VC_LOCATED, role_fail=bit(9))
    check("its rerun located on another column: another rerun", (ACT_NAMES[action], witness, rec.fmap()),
          ("retry", 0, committed))
    action, _, _, _ = rec.decide(2, VC_PASS)
    check("that rerun passes: release", ACT_NAMES[action], "release")

    rec.reset(bit(5))
    action, witness, _, _ = rec.decide(0, VC_LOCATED, role_fail=bit(13) | bit(14))
    check("one committed and two new columns: retry on the same map", (ACT_NAMES[action], witness),
          ("retry", 0))
    action, _, _, _ = rec.decide(1, VC_LOCATED, role_fail=bit(13) | bit(14))
    check("that rerun fails: fatal", ACT_NAMES[action], "fatal")

    rec.reset(bit(31))
    rec.decide(0, VC_LOCATED, role_fail=bit(33))
    action, _, commit, _ = rec.decide(1, VC_LOCATED, role_fail=bit(33))
    check("second permanent wide column: committed", (ACT_NAMES[action], commit, rec.fmap()),
          ("retry", bit(33), bit(31) | bit(33)))
    check("second permanent wide column: released at ATT 2", ACT_NAMES[rec.decide(2, VC_PASS)[0]], "release")

    own_map_cases(rec)

    # Keep the rest of the table
    print("[recover] plain retries and the attempt limit")
    rec.reset()
    check("unlocated first run: retry", ACT_NAMES[rec.decide(0, VC_UNLOC)[0]], "retry")
    check("unlocated second run: fatal", ACT_NAMES[rec.decide(1, VC_UNLOC)[0]], "fatal")
    rec.reset()
    rec.decide(0, VC_UNLOC)
    action, _, commit, transient = rec.decide(1, VC_PASS)
    check("unlocated first run, retry passes: transient", (ACT_NAMES[action], commit, transient, rec.fmap()),
          ("release", 0, 1, 0))
    rec.reset()
    check("located third run: fatal", ACT_NAMES[rec.decide(2, VC_LOCATED, role_fail=bit(1))[0]], "fatal")
    rec.reset()
    action, _, _, transient = rec.decide(0, VC_PASS)
    check("pass: release, no transient", (ACT_NAMES[action], transient), ("release", 0))
    rec.reset()
    rec.decide(0, VC_PASS, mirror=1)
    action, _, commit, _ = rec.decide(0, VC_PASS, mirror=1)
    check("mirror failing on two tiles: spare committed", (ACT_NAMES[action], commit), ("release", bit(34)))

    if FAILURES:
        for failure in FAILURES:
            print("[recover] FAIL " + failure)
        print("TEST FAILED")
        sys.exit(1)
    print("TEST PASSED")


if __name__ == "__main__":
    main()

# ============================================================================
# eq_common.py
# Helpers shared by the eqcheck proof scripts
# ============================================================================

import os
import subprocess


def run(command, folder, log):
    with open(log, "w") as handle:
        return subprocess.run(command, cwd=folder, stdout=handle, stderr=subprocess.STDOUT).returncode


def read_findings(path):
    with open(path) as handle:
        return [line.split()[0] for line in handle if line.strip()]


# eqcheck on the job of the work folder. Prints its last verdict and returns
# its exit status, of which only 0 is a proof.
def prove(work):
    log = os.path.join(work, "eq.log")
    status = run(["eqcheck", "--config", "job.yaml"], work, log)
    with open(log) as handle:
        verdicts = [line.strip() for line in handle if "Verdict:" in line]
    print(verdicts[-1] if verdicts else "no verdict")
    return status

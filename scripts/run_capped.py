"""Run a command with a cap on its output and its wall-clock time."""
import os
import subprocess
import time

def run_capped(command, cwd=None, timeout=None, cap=4 << 20):
    """Run a command and keep at most cap bytes of its output; a run that prints more is stopped."""
    started = time.time()
    process = subprocess.Popen(command, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT)
    kept = bytearray()
    note = ""
    os.set_blocking(process.stdout.fileno(), False)
    while True:
        chunk = process.stdout.read(1 << 16)
        if chunk:
            kept += chunk[: max(0, cap - len(kept))]
            if len(kept) >= cap:
                process.kill()
                note = "\noutput past %d bytes, run stopped\n" % cap
        elif process.poll() is not None:
            break
        else:
            time.sleep(0.05)
        if timeout and time.time() - started > timeout and process.poll() is None:
            process.kill()
            note = "\nwall-clock time-out\n"
    code = process.wait()
    return kept.decode(errors="replace") + note, code, note.startswith("\nwall")

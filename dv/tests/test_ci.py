# =============================================================================
# test_ci.py : CI summary, time-outs and the schedule estimate
# =============================================================================

import pathlib
import subprocess
import sys

import pytest

DV = pathlib.Path(__file__).resolve().parent.parent
sys.path.insert(0, str(DV))

import results  # noqa: E402
import timing  # noqa: E402

KNOWN = {"loops/lock_8psk_10": "does not lock", "mutant:M38:survived": "not analysed"}


@pytest.fixture
def build(tmp_path):
    (tmp_path / "results").mkdir()
    (tmp_path / "timing").mkdir()
    for name in results.EXPECTED:
        (tmp_path / "results" / f"{name}.txt").write_text(f"pass {name} one\n")
    return tmp_path


def row(step, kind, name, start, end, cpu, code=0):
    return "\t".join([step, kind, name, f"{start:.1f}", f"{end:.1f}", f"{end - start:.1f}",
                      f"{cpu:.1f}", str(code)]) + "\n"


def failures(build, make_status=0):
    lines = results.summary(build / "results", build / "timing", KNOWN, make_status)
    return [line for line in lines if line.startswith("fail")]


# Summary
def test_clean_run_passes(build):
    assert failures(build) == []


def test_missing_result_file_fails(build):
    (build / "results" / "mutants.txt").unlink()
    assert failures(build) == ["fail missing mutants.txt, the step did not run"]


def test_known_failure_is_known(build):
    (build / "results" / "test.txt").write_text("fail test loops/lock_8psk_10 build/loops/x.log\n")
    (build / "results" / "mutants.txt").write_text("fail mutant M38 survived (reset_mid_job)\n")
    lines = results.summary(build / "results", build / "timing", KNOWN, 0)
    assert failures(build) == []
    assert sum(line.startswith("known") for line in lines) == 2


def test_known_test_stopped_by_time_out_fails(build):
    (build / "results" / "test.txt").write_text(
        "fail test loops/lock_8psk_10 stopped by its time-out of 2400 s of CPU time, see x.log\n")
    assert len(failures(build)) == 1


@pytest.mark.parametrize("step, kind, name", [
    ("formal", "proof", "issue-bmc"),
    ("test-top", "test", "top/lock"),
    ("test-units", "build", "fft"),
    ("test4", "test", "fft/fft256_impulse"),
    ("test4-top", "piece", "reset_x-x"),
    ("mutants", "proof", "M51"),
    ("mutants", "test", "M07"),
])
def test_every_time_out_fails(build, step, kind, name):
    # The step's own result file says pass, as a writer that missed the
    # time-out would, and the timing row still fails the run
    (build / "timing" / f"{step}.tsv").write_text(
        row(step, kind, name, 0, 10, 5) + row(step, kind, name + "-next", 10, 4000, 1500, 124))
    lines = failures(build)
    assert len(lines) == 1
    assert lines[0].startswith(f"fail time-out {step} {kind} {name}-next stopped by its time-out")


def test_make_failure_without_failure_line_fails(build):
    assert len(failures(build, make_status=2)) == 1


def test_no_results_fails(tmp_path):
    (tmp_path / "results").mkdir()
    lines = results.summary(tmp_path / "results", tmp_path / "timing", KNOWN, 0)
    assert all(line.startswith("fail") for line in lines)
    assert len(lines) == len(results.EXPECTED)


def test_command_line_exit_code(build):
    (build / "timing" / "formal.tsv").write_text(row("formal", "proof", "output-prove", 0, 6000, 1500, 124))
    run = subprocess.run([sys.executable, str(DV / "results.py"), "--build", str(build), "--make-status", "2"],
                         capture_output=True, text=True)
    assert run.returncode == 1
    assert "fail time-out formal proof output-prove" in run.stdout
    assert run.stdout.splitlines()[-1] == "results: 11 passed, 1 failed"


# Time-outs of a timed run
# The wall-clock guard is raised here, because at the start of a CI run on 2
# cores the spinning process can get less than a quarter of a core, and the
# guard of four times the limit then stops it first
def test_cpu_limit_stops_run(tmp_path):
    log = tmp_path / "spin.log"
    code = timing.run([sys.executable, "-c", "while True: pass"], log=log, cpu_limit=1, guard=60)
    assert code == timing.TIMEOUT_CODE
    assert "CPU-time limit of 1 s reached" in log.read_text()


# Estimate
def test_estimate_follows_cores():
    rows = []
    for number in range(8):
        rows.append(dict(step="test-top", kind="test", name=f"top/t{number}", start=0.0, end=100.0,
                         wall=100.0, cpu=100.0, code="0"))
    rows.append(dict(step="test-units", kind="test", name="fft/a", start=0.0, end=50.0, wall=50.0,
                     cpu=50.0, code="0"))
    rows.append(dict(step="mutants", kind="test", name="M01", start=60.0, end=70.0, wall=10.0,
                     cpu=10.0, code="0"))
    eight, spans = timing.estimate([dict(r) for r in rows], 8)
    two, _ = timing.estimate([dict(r) for r in rows], 2)
    assert spans["mutants"][0] == pytest.approx(spans["test-units"][1])
    assert two == pytest.approx(860 / 2, rel=0.01)
    assert eight < two


def test_estimate_builds_in_make_order():
    assert timing.make_list("CI_TOP_FIRST")[0] == "tx_loopback"
    rows = [dict(step="test-top", kind=kind, name=name, start=0.0, end=100.0, wall=100.0,
                 cpu=cpu, code="0")
            for kind, name, cpu in (("build", "top", 400.0), ("build", "tx_loopback", 100.0),
                                    ("build", "tx_top", 400.0), ("test", "tx_loopback/loopback_all", 600.0))]
    _, jobs = timing.ci_jobs(rows, 8)
    builds = sorted((job for job in jobs if job.slot == "build"), key=lambda job: job.order)
    assert sum(part[0] for part in builds[0].parts) == pytest.approx(100.0)


# Assertion control read once
def test_assert_control_read_once(tmp_path):
    query = "vlSymsp->_vm_contextp__->assertCtlGet(VerilatedAssertCtlQuery::ASSERT_CTL_ON, 1, 1)"
    (tmp_path / "Vtb__0.cpp").write_text(f"    if ({query}) {{\n")
    script = DV / "ci_assert_control.py"
    subprocess.run([sys.executable, str(script), str(tmp_path)], check=True, capture_output=True)
    text = (tmp_path / "Vtb__0.cpp").read_text()
    assert "static const uint32_t answer" in text and text.count("assertCtlGet") == 1


def test_assert_control_left_when_changed(tmp_path):
    query = "vlSymsp->_vm_contextp__->assertCtlGet(VerilatedAssertCtlQuery::ASSERT_CTL_ON, 1, 1)"
    text = f"    vlSymsp->_vm_contextp__->assertCtl(2, 1, 7);\n    if ({query}) {{\n"
    (tmp_path / "Vtb__0.cpp").write_text(text)
    script = DV / "ci_assert_control.py"
    subprocess.run([sys.executable, str(script), str(tmp_path)], check=True, capture_output=True)
    assert (tmp_path / "Vtb__0.cpp").read_text() == text


def test_assert_control_needs_sources(tmp_path):
    script = DV / "ci_assert_control.py"
    assert subprocess.run([sys.executable, str(script), str(tmp_path)], capture_output=True).returncode != 0

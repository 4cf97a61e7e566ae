import hashlib
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
SOURCE_SUFFIXES = {".sv", ".svh", ".v", ".vh", ".f", ".vlt", ".py", ".csv", ".sby", ".eqy", ".txt"}


def read_file_list(path):
    """Sources of a file list, with nested -f lists expanded, relative to the repository."""
    sources = []
    for line in (ROOT / path).read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-f ") or line.startswith("-F "):
            sources += read_file_list(line[3:].strip())
        elif line.startswith("+") or line.startswith("-"):
            continue
        else:
            sources.append(ROOT / line)
    missing = [str(source) for source in sources if not source.exists()]
    if missing:
        raise FileNotFoundError(f"{path} names missing files: {missing}")
    return sources


def shared_build(runner, build_dir, jobs=None, **arguments):
    """Builds a model that several pytest workers share.

    The first worker to take the folder's lock builds the model and the others wait for it,
    then find it current.
    """
    import fcntl

    import cocotb_tools.runner

    build_dir.mkdir(parents=True, exist_ok=True)
    with open(build_dir / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if jobs:
            cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = jobs
        runner.build(build_dir=build_dir, **arguments)
    return runner


def source_digest():
    """One digest of the sources under rtl/ and dv/, to tell whether test results still match the tree.

    The mutant table and its scripts are left out, because no test reads them.
    """
    digest = hashlib.sha1()
    for folder in ("rtl", "dv"):
        for path in sorted((ROOT / folder).rglob("*")):
            if path.is_relative_to(ROOT / "dv" / "mutants"):
                continue
            if path.is_file() and (path.suffix in SOURCE_SUFFIXES or path.name == "exclusions"):
                digest.update(str(path.relative_to(ROOT)).encode() + b"\0" + path.read_bytes())
    return digest.hexdigest()

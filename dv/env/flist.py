from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]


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

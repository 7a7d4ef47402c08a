import hashlib
from importlib.metadata import version
from pathlib import Path

# Once a model has linked, its generated C++, objects and precompiled headers are deleted and
# the list of files that the simulator read is kept beside the binary. A build is then skipped
# while its settings and every listed file are unchanged, because a rebuild starts from nothing.
# A skipped build leaves the runner without its sources, so each test names the language.
GENERATED = {".o", ".a", ".d", ".h", ".gch", ".cpp", ".mk"}


def signature(folder, settings):
    digest = hashlib.sha256(repr((settings, version("cocotb"))).encode())
    for name in (folder / "inputs").read_text().split():
        digest.update(Path(name).read_bytes())
    return digest.hexdigest()


def model_current(folder, binary, settings):
    try:
        return (folder / binary).is_file() and (folder / "built").read_text() == signature(folder, settings)
    except OSError:
        return False


def clear(folder):
    """Delete the generated files of the model in folder, which may be left from a build stopped
    part way."""
    (folder / "built").unlink(missing_ok=True)
    if folder.is_dir():
        for path in folder.iterdir():
            if path.is_file() and (path.suffix in GENERATED or path.name.endswith("__verFiles.dat")):
                path.unlink()


def prune(folder, settings):
    inputs = set()
    for depends in folder.glob("*__ver.d"):
        inputs.update(depends.read_text().split(" : ", 1)[1].split())
    clear(folder)
    (folder / "inputs").write_text("".join(f"{name}\n" for name in sorted(inputs)))
    (folder / "built").write_text(signature(folder, settings))

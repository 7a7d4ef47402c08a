DIR_CODES = {"up": 0, "down": 1, "either": 2, "pause": 3}
OP_CODES = {"r0": 0, "r1": 1, "w0": 2, "w1": 3}
CREAD_CODES = {"r0": 2, "r1": 3}
CREAD_LSB = 12


def element(direction, ops=""):
    """One program word: element("up", "r0,w1"), element("up", "r0,w1:r0") or element("pause", 5000)."""
    code = DIR_CODES[direction]
    if code == DIR_CODES["pause"]:
        return code | (int(ops) << 8)
    names = [op.strip() for op in ops.split(",") if op.strip()]
    if not 1 <= len(names) <= 6:
        raise ValueError(f"{len(names)} operations in one element")
    arg = 0
    for index, name in enumerate(names):
        operation, _, cread = (part.strip() for part in name.partition(":"))
        arg |= OP_CODES[operation] << (2 * index)
        if cread:
            if not operation.startswith("w"):
                raise ValueError(f"{name}: only a write carries a concurrent read")
            arg |= CREAD_CODES[cread] << (CREAD_LSB + 2 * index)
    return code | (len(names) << 5) | (arg << 8)


def program(text):
    """Words of a program written as 'up(w0) down(r0,w1:r0) pause(100)'."""
    words = []
    for item in text.replace(";", " ").split(")"):
        item = item.strip()
        if not item:
            continue
        direction, _, ops = item.partition("(")
        words.append(element(direction.strip(), ops))
    return words


MARCH_CM = program("either(w0) up(r0,w1) up(r1,w0) down(r0,w1) down(r1,w0) either(r0)")
MARCH_X = program("up(w0) up(r0,w1) up(r1,w0)")
MARCH_SS = program(
    "either(w0) up(r0,r0,w0,r0,w1) up(r1,r1,w1,r1,w0) down(r0,r0,w0,r0,w1) down(r1,r1,w1,r1,w0) either(r0)"
)
MARCH_CM_2P = program("either(w0) up(r0,w1:r0) up(r1,w0:r1) down(r0,w1:r0) down(r1,w0:r1) either(r0)")

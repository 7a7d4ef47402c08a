BG_SOLID = 0
BG_CHECKER = 1
BG_ROW_STRIPE = 2
BG_COL_STRIPE = 3
BG_WALK1 = 4
BG_WALK0 = 5


def background_bit(bg, bit, row, col, col_mux, walk):
    line = bit * col_mux + col
    if bg == BG_SOLID:
        return 0
    if bg == BG_CHECKER:
        return (line + row) & 1
    if bg == BG_ROW_STRIPE:
        return row & 1
    if bg == BG_COL_STRIPE:
        return line & 1
    if bg == BG_WALK1:
        return int(bit == walk)
    if bg == BG_WALK0:
        return int(bit != walk)
    raise ValueError(f"BG {bg} is refused")


def background_word(bg, row, col, width, col_mux, walk):
    word = 0
    for bit in range(width):
        word |= background_bit(bg, bit, row, col, col_mux, walk) << bit
    return word


class Backgrounds:
    """Background words of one macro, cached on row parity, column select and pass."""

    def __init__(self, bg, width, col_mux):
        self.bg = bg
        self.width = width
        self.col_mux = col_mux
        self._cache = {}

    def word(self, row, col, walk):
        key = (row & 1, col, walk)
        word = self._cache.get(key)
        if word is None:
            word = background_word(self.bg, row, col, self.width, self.col_mux, walk)
            self._cache[key] = word
        return word

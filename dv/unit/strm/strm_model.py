"""Memory formats of limbs and rows, written from the interface specification."""

COEF_W = 36
COEF_MASK = (1 << COEF_W) - 1
WORD_W = 144
BLOCK = 1024


def limb_bytes(coefs):
    """Coefficient k at bits 36k of the little-endian byte string."""
    value = 0
    for k, coef in enumerate(coefs):
        value |= (coef & COEF_MASK) << (COEF_W * k)
    return value.to_bytes(len(coefs) * COEF_W // 8, "little")


def limb_coefs(data, n):
    value = int.from_bytes(data, "little")
    return [(value >> (COEF_W * k)) & COEF_MASK for k in range(n)]


def limb_rows(coefs, width):
    """Row r holds coefficients rW .. rW+W-1, coefficient rW+j at bits 36j."""
    rows = []
    for start in range(0, len(coefs), width):
        value = 0
        for j in range(width):
            value |= coefs[start + j] << (COEF_W * j)
        rows.append(value)
    return rows


def limb_blocks(n):
    return n * COEF_W // 8 // BLOCK


def row_skew(row, banks):
    """Bank skew of a row counted from the start of its limb buffer."""
    shift = banks.bit_length() - 1
    return (row + (row >> shift) + (row >> (shift + 2))) % banks

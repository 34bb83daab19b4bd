"""Bank map of the scratchpad and the access patterns that must be conflict-free."""

import pytest

# banks, row width in coefficients, rows per limb buffer
BUILDS = {
    "full": {"banks": 64, "width": 256, "rows": [16, 32, 64, 128, 256]},
    "small": {"banks": 16, "width": 64, "rows": [64, 128, 256]},
}


def skew(row, banks):
    return (row + row // banks + row // (4 * banks)) % banks


def bank_of(row, column, banks):
    return (column + skew(row, banks)) % banks


def row_vectors(rows, banks):
    for row in range(rows):
        yield "row", [(row, column) for column in range(banks)]


def full_column_vectors(rows, banks):
    if rows <= banks:
        # every row of the buffer, banks/rows word columns each
        for first in range(rows):
            columns = [first + rows * step for step in range(banks // rows)]
            yield "all rows", [(row, column) for row in range(rows) for column in columns]
    else:
        for start in range(0, rows, banks):
            for column in range(banks):
                yield "aligned row run", [(start + offset, column) for offset in range(banks)]


def small_column_vectors(rows, banks):
    for start in range(0, rows, banks):
        for column in range(banks):
            yield "aligned row run", [(start + offset, column) for offset in range(banks)]
    if rows == 128:
        for row in range(64):
            for first in range(2):
                words = [(r, first + 2 * step) for r in (row, row + 64) for step in range(8)]
                yield "rows r, r+64", words
    if rows == 256:
        for row in range(64):
            for first in range(4):
                words = [
                    (row + 64 * turn, first + 4 * step) for turn in range(4) for step in range(4)
                ]
                yield "rows r + 64t", words


def vectors(build, rows):
    banks = BUILDS[build]["banks"]
    yield from row_vectors(rows, banks)
    if build == "full":
        yield from full_column_vectors(rows, banks)
    else:
        yield from small_column_vectors(rows, banks)


def check_vector(words, banks):
    assert len(words) == banks
    assert len(set(words)) == banks, "word repeated"
    touched = sorted(bank_of(row, column, banks) for row, column in words)
    assert touched == list(range(banks)), "bank touched twice"


@pytest.mark.parametrize("build", sorted(BUILDS))
def test_bankmap(build):
    banks = BUILDS[build]["banks"]
    for rows in BUILDS[build]["rows"]:
        covered = {}
        for kind, words in vectors(build, rows):
            check_vector(words, banks)
            covered.setdefault(kind, []).extend(words)
        # each pattern family reads every word of the limb buffer exactly once
        for kind, words in covered.items():
            assert len(words) == rows * banks, (build, rows, kind)
            assert len(set(words)) == rows * banks, (build, rows, kind)


def test_bankmap_rejects_unaligned_run():
    # An unaligned run of 64 rows crosses a skew step and must collide
    words = [(32 + offset, 0) for offset in range(64)]
    with pytest.raises(AssertionError):
        check_vector(words, 64)

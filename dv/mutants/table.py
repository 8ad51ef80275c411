import csv
from pathlib import Path

COLUMNS = ["id", "unit", "file", "line", "operator", "old", "new", "test", "status", "note"]


def read(path):
    path = Path(path)
    with path.open(newline="") as stream:
        reader = csv.DictReader(
            stream, delimiter="\t", quoting=csv.QUOTE_NONE, quotechar=None, escapechar="\\",
        )
        if reader.fieldnames != COLUMNS:
            raise SystemExit(f"{path}: header must be {' '.join(COLUMNS)}")
        return list(reader)


def write(path, rows):
    with Path(path).open("w", newline="") as stream:
        writer = csv.DictWriter(
            stream, fieldnames=COLUMNS, delimiter="\t", quoting=csv.QUOTE_NONE,
            quotechar=None, escapechar="\\", lineterminator="\n",
        )
        writer.writeheader()
        for row in rows:
            writer.writerow({key: str(row[key]).replace("\t", " ") for key in COLUMNS})

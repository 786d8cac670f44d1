#!/usr/bin/env python3
import pathlib
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.tsv"


def main():
    rows = [line.split("\t") for line in TABLE.read_text().splitlines()]
    header, body = rows[0], rows[1:]
    column = {name: index for index, name in enumerate(header)}
    gone = []
    for row in body:
        path = ROOT / row[column["file"]]
        number = int(row[column["line"]])
        old = row[column["old"]]
        lines = [text.strip() for text in path.read_text().split("\n")] if path.exists() else []
        if 0 < number <= len(lines) and lines[number - 1] == old:
            continue
        hits = [index + 1 for index, text in enumerate(lines) if text == old]
        # Rows leave the table only by hand, so a gone row is reported and kept
        if not hits:
            gone.append(row[column["id"]])
            print(f"{row[column['id']]}\tgone\t{row[column['file']]}:{number}")
            continue
        # A text that occurs more than once goes to the occurrence nearest its old number
        found = min(hits, key=lambda hit: abs(hit - number))
        note = f" (one of {len(hits)})" if len(hits) > 1 else ""
        print(f"{row[column['id']]}\tmoved\t{row[column['file']]}:{number} -> {found}{note}")
        row[column["line"]] = str(found)
    TABLE.write_text("\n".join("\t".join(row) for row in rows) + "\n")
    return 1 if gone else 0


if __name__ == "__main__":
    sys.exit(main())

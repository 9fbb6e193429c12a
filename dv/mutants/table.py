# Mutant table in the mutation document

import re
from dataclasses import dataclass
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
DOCUMENT = ROOT / "doc" / "mutants.rst"

ROW_COLUMNS = ["ID", "Unit", "File", "Line", "Class", "Operator", "Old text", "New text", "Test", "Result"]
DRAW_COLUMNS = ["Rows", "Commit"]
WAIVER_COLUMNS = ["ID", "Reason"]
PROOF_COLUMNS = ["ID", "Proof", "Reason"]
REMOVED_COLUMNS = ["ID", "File", "Old text", "New text", "Reason"]

# Sections of the document, each holding one list-table
ROWS_TITLE = "Rows"
DRAWS_TITLE = "Draws"
WAIVERS_TITLE = "Waived rows"
PROOFS_TITLE = "Equivalent rows"
REMOVED_TITLE = "Removed rows"
MAX_WAIVERS = 2

ROW_ID_PATTERN = re.compile(r"^M\d{2,}$")


class TableError(Exception):
    pass


@dataclass
class Row:
    ident: str
    unit: str
    file: str
    line: int
    kind: str
    operator: str
    old: str
    new: str
    test: str
    result: str


def literal(text):
    if "``" in text or text != text.strip() or not text or text.endswith("\\"):
        raise TableError(f"text cannot be set as an inline literal: {text!r}")
    return f"``{text}``"


def unliteral(cell, where):
    if not (cell.startswith("``") and cell.endswith("``") and len(cell) > 4):
        raise TableError(f"{where}: expected an inline literal, found {cell!r}")
    return cell[2:-2]


def format_table(caption, columns, records, widths=None):
    lines = [f".. list-table:: {caption}", "   :header-rows: 1"]
    if widths:
        lines.append("   :widths: " + " ".join(str(width) for width in widths))
    lines.append("")
    for record in [columns] + records:
        for index, cell in enumerate(record):
            bullet = "* -" if index == 0 else "  -"
            lines.append(f"   {bullet} {cell}".rstrip())
    return lines


def row_cells(row):
    return [
        row.ident,
        row.unit,
        literal(row.file),
        str(row.line),
        row.kind,
        row.operator,
        literal(row.old),
        literal(row.new),
        row.test,
        row.result,
    ]


def section_span(lines, title):
    """Return the first and last line index of a section's body."""
    for index in range(len(lines) - 1):
        if lines[index] == title and re.fullmatch(r"-+", lines[index + 1]) and len(lines[index + 1]) == len(title):
            start = index + 2
            end = len(lines)
            for later in range(start, len(lines) - 1):
                if lines[later] and re.fullmatch(r"-+", lines[later + 1]) and len(lines[later + 1]) == len(lines[later]):
                    end = later
                    break
            return start, end
    raise TableError(f"section '{title}' not found in {DOCUMENT.name}")


def parse_list_table(lines, start, end, columns, title, optional=False):
    """Read the list-table of a section as records with the line of each cell."""
    records = []
    directive = None
    for index in range(start, end):
        if lines[index].startswith(".. list-table::"):
            directive = index
            break

    # Take a section without a table as empty, because a list-table needs a body row
    if directive is None:
        if optional:
            return []
        raise TableError(f"section '{title}' holds no list-table")
    current = None
    for index in range(directive + 1, end):
        text = lines[index]
        if text.startswith("   * -"):
            current = [(text[6:].strip(), index)]
            records.append(current)
        elif text.startswith("     -"):
            if current is None:
                raise TableError(f"line {index + 1}: cell outside a row")
            current.append((text[6:].strip(), index))
        elif text.startswith("       ") and current is not None and text.strip():
            # Join the continuation lines of a cell
            cell, first = current[-1]
            current[-1] = ((cell + " " + text.strip()).strip(), first)
        elif text.startswith("   :") or not text.strip():
            continue
        elif not text.startswith("   "):
            break
        else:
            raise TableError(f"line {index + 1}: cannot read {text!r}")
    if not records:
        raise TableError(f"section '{title}' has no header row")
    header = [cell for cell, _ in records[0]]
    if header != columns:
        raise TableError(f"section '{title}' has columns {header}, expected {columns}")
    for record in records[1:]:
        if len(record) != len(columns):
            raise TableError(f"line {record[0][1] + 1}: row has {len(record)} cells, expected {len(columns)}")
    return records[1:]


@dataclass
class Document:
    lines: list
    rows: list
    row_lines: dict
    draws: list
    waivers: dict
    proofs: dict
    removed: list


def read_document(path=DOCUMENT):
    if not path.is_file():
        raise TableError(f"{path.name} not found")
    lines = path.read_text().splitlines()

    # Read the rows
    start, end = section_span(lines, ROWS_TITLE)
    rows = []
    row_lines = {}
    for record in parse_list_table(lines, start, end, ROW_COLUMNS, ROWS_TITLE):
        cells = [cell for cell, _ in record]
        where = f"line {record[0][1] + 1}"
        if not ROW_ID_PATTERN.match(cells[0]):
            raise TableError(f"{where}: bad row ID {cells[0]!r}")
        if not cells[3].isdigit():
            raise TableError(f"{where}: bad line number {cells[3]!r}")
        row = Row(
            ident=cells[0],
            unit=cells[1],
            file=unliteral(cells[2], where),
            line=int(cells[3]),
            kind=cells[4],
            operator=cells[5],
            old=unliteral(cells[6], where),
            new=unliteral(cells[7], where),
            test=cells[8],
            result=cells[9],
        )
        if any(other.ident == row.ident for other in rows):
            raise TableError(f"{where}: row {row.ident} is listed twice")
        rows.append(row)
        row_lines[row.ident] = [index for _, index in record]

    # Read the draws, waivers, proofs and removed rows
    start, end = section_span(lines, DRAWS_TITLE)
    draws = [[cell for cell, _ in record] for record in parse_list_table(lines, start, end, DRAW_COLUMNS, DRAWS_TITLE)]
    waivers = {}
    start, end = section_span(lines, WAIVERS_TITLE)
    for record in parse_list_table(lines, start, end, WAIVER_COLUMNS, WAIVERS_TITLE, optional=True):
        ident, reason = (cell for cell, _ in record)
        if not reason:
            raise TableError(f"waiver of {ident} has no reason")
        waivers[ident] = reason
    if len(waivers) > MAX_WAIVERS:
        raise TableError(f"{len(waivers)} rows are waived, at most {MAX_WAIVERS} may be")
    proofs = {}
    start, end = section_span(lines, PROOFS_TITLE)
    for record in parse_list_table(lines, start, end, PROOF_COLUMNS, PROOFS_TITLE, optional=True):
        ident, command, reason = (cell for cell, _ in record)
        if not reason:
            raise TableError(f"proof of {ident} has no reason")
        proofs[ident] = unliteral(command, f"line {record[0][1] + 1}")
    start, end = section_span(lines, REMOVED_TITLE)
    removed = []
    for record in parse_list_table(lines, start, end, REMOVED_COLUMNS, REMOVED_TITLE, optional=True):
        cells = [cell for cell, _ in record]
        where = f"line {record[0][1] + 1}"
        removed.append((cells[0], unliteral(cells[1], where), unliteral(cells[2], where), unliteral(cells[3], where), cells[4]))
    for ident in list(waivers) + list(proofs):
        if not any(row.ident == ident for row in rows):
            raise TableError(f"{ident} is waived or proved but is not a row")
    return Document(lines, rows, row_lines, draws, waivers, proofs, removed)

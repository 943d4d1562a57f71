#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# check_table.py
# Compares the RTL decision table with the message model
# -----------------------------------------------------------------------------

"""Compare the slice's decision and completion tables row by row.

Both files label each table entry with a comment that names its rows (for
example "R3, R4" or "I1 (S)").  A row's plan is read from the statements of
its labelled block, the unlabelled blocks inside it and the blocks around
it.  Each statement is translated into a common vocabulary, and a statement,
comment or condition that the script does not know stops it with an error.

Usage: check_table.py [RTL_TABLE] [MODEL]
"""

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
RTL_FILE = ROOT / "rtl/pipe/lhn_pipe_table.sv"
MODEL_FILE = ROOT / "model/lhn_msg.m"

ROW = r"[A-Z][0-9]+(?: \([ISOU]\))?"
LABEL = re.compile(rf"^(?P<rows>{ROW}(?:, {ROW})*)(?P<rest>[:, ].*)?$")
LOOKS_LIKE_ROW = re.compile(r"^[A-Z][0-9]")

# Branches of the RTL that the model leaves out
EXCLUDED = {"Memory error", "Failed forward"}

FIELDS = ("error", "snoops", "grant", "sf", "slc", "completion")


class ParseError(Exception):
    pass


# -----------------------------------------------------------------------------
# Block tree
# -----------------------------------------------------------------------------

class Block:
    def __init__(self, parent, condition, line):
        self.parent = parent
        self.condition = condition
        self.line = line
        self.rows = []
        self.excluded = False
        self.statements = []
        self.children = []
        if parent is not None:
            parent.children.append(self)

    def label(self, rows, line, where):
        if self.rows or self.excluded:
            raise ParseError(f"{where}:{line}: second label in one block")
        self.rows = rows


def add_comment(block, text, line, where):
    if text in EXCLUDED:
        block.excluded = True
        return
    match = LABEL.match(text)
    if match:
        block.label([row.strip() for row in match.group("rows").split(", ")], line, where)
    elif LOOKS_LIKE_ROW.match(text):
        raise ParseError(f"{where}:{line}: malformed row label '{text}'")


# -----------------------------------------------------------------------------
# RTL table
# -----------------------------------------------------------------------------

def rtl_region(lines, title):
    """Line numbers and text of the always_comb block after a section title."""
    for index, text in enumerate(lines):
        if text.strip() == f"// {title}":
            for start in range(index + 1, len(lines)):
                if lines[start].strip() == "always_comb begin":
                    return start
            break
    raise ParseError(f"{RTL_FILE.name}: no always_comb block under '{title}'")


def parse_rtl(lines, start, prefix):
    where = RTL_FILE.name
    root = Block(None, None, start + 1)
    block = None
    depth = 0
    assign = re.compile(rf"^{prefix}\.(\w+)\s*=\s*([\w']+);$")
    for number in range(start, len(lines)):
        line = number + 1
        text = lines[number].strip()
        if not text:
            continue
        if number == start:
            block = root
            depth = 1
            continue
        if text.startswith("//"):
            add_comment(block, text[2:].strip(), line, where)
            continue
        if text in ("end", "end else begin") or text.startswith("end else if ("):
            closed = block
            block = block.parent
            depth -= 1
            if depth == 0:
                return root
            if text == "end else begin":
                block = Block(block, negate(closed.condition, line, where), line)
                depth += 1
            elif text.startswith("end else if ("):
                condition = re.match(r"^end else if \((.*)\) begin$", text)
                if not condition:
                    raise ParseError(f"{where}:{line}: cannot read '{text}'")
                block = Block(block, condition.group(1), line)
                depth += 1
            continue
        match = re.match(r"^if \((.*)\) begin$", text)
        if match:
            block = Block(block, match.group(1), line)
            depth += 1
            continue
        match = re.match(r"^([\w, ]+): begin$", text)
        if match:
            block = Block(block, None, line)
            depth += 1
            continue
        if re.match(r"^case \(\w+\)$", text) or text in ("endcase", f"{prefix} = ROW_NONE;"):
            continue
        match = assign.match(text)
        if match:
            block.statements.append((match.group(1), match.group(2), line))
            continue
        raise ParseError(f"{where}:{line}: cannot read '{text}'")
    raise ParseError(f"{where}: table block not closed")


def negate(condition, line, where):
    known = {"snoop.any_data": "!snoop.any_data", "!snoop.any_data": "snoop.any_data",
             "!isundefined(h.base)": "isundefined(h.base)",
             "!SlcHas(l)": "SlcHas(l)"}
    if condition is None:
        return None
    if condition in known:
        return known[condition]
    return f"!({condition})"


RTL_GRANT = {"GRANT_I": "none", "GRANT_S": "S", "GRANT_E": "E", "GRANT_M": "M",
             "GRANT_BY_SLC": "M if the SLC copy is dirty, else E"}
RTL_SNOOP = {"SNOOP_NONE": "none", "SNOOP_OWNER": "owner", "SNOOP_INV_OTHERS": "INV to the others",
             "SNOOP_INV_ALL": "INV to every holder",
             "SNOOP_INV_DATA_OTHERS": "INV_DATA to the owner, INV to the others",
             "SNOOP_INV_DATA_ALL": "INV_DATA to the owner, INV to every holder"}
RTL_OWNER_SNOOP = {"SNP_FWD_SHARED": "FWD_SHARED to the owner",
                   "SNP_FWD_UNIQUE": "FWD_UNIQUE to the owner",
                   "SNP_ONCE": "ONCE to the owner", "SNP_CLEAN": "CLEAN to the owner"}
RTL_SF = {"SF_KEEP": None, "SF_ALLOCATE": "U(R)", "SF_UNIQUE": "U(R)", "SF_ADD": "add R",
          "SF_REMOVE": "remove R", "SF_INVALIDATE": "I", "SF_DEMOTE_OWNER": "owner to S",
          "SF_FWD_SHARED_DONE": "add R, S unless the owner reports O"}
RTL_SLC = {"SLC_NONE": None, "SLC_READ": None, "SLC_HOLD": None,
           "SLC_TAKE": "invalidate", "SLC_INVALIDATE": "invalidate",
           "SLC_FILL_DIRTY": "fill dirty", "SLC_FILL_CLEAN": "fill clean on an SLC miss",
           "SLC_WRITEBACK": "dirty copy to memory, kept clean",
           "SLC_WRITEBACK_INV": "dirty copy to memory, invalidated"}
RTL_CONDITION = {"snoop.any_data": "with data", "!snoop.any_data": "without data",
                 "snoop.forwarded": ""}
RTL_IGNORED = {"resp", "wait_ack", "data"}


def rtl_tokens(field, value, line):
    """Plan entries of one RTL assignment, as (field, value) pairs."""
    where = f"{RTL_FILE.name}:{line}"
    table = {"grant": RTL_GRANT, "snoops": RTL_SNOOP, "owner snoop": RTL_OWNER_SNOOP,
             "sf": RTL_SF, "slc": RTL_SLC}
    field = {"snoop": "snoops", "snoop_opcode": "owner snoop"}.get(field, field)
    if field in RTL_IGNORED:
        return [("data", value)] if field == "data" else []
    if field == "protocol_err":
        if value != "1'b1":
            raise ParseError(f"{where}: protocol_err set to {value}")
        return [("error", "yes")]
    if field == "mem_write":
        if value != "1'b1":
            raise ParseError(f"{where}: mem_write set to {value}")
        return [("memory", "write")]
    if field == "complete":
        if value not in ("COMPLETE_NO", "COMPLETE_YES", "COMPLETE_IF_MEMORY"):
            raise ParseError(f"{where}: unknown completion plan {value}")
        return [("complete", value)]
    if field in table:
        if value not in table[field]:
            raise ParseError(f"{where}: unknown {field} value {value}")
        return [(field, table[field][value])]
    raise ParseError(f"{where}: unknown row field {field}")


# -----------------------------------------------------------------------------
# Model table
# -----------------------------------------------------------------------------

def model_region(lines, procedure, switch):
    for index, text in enumerate(lines):
        if text.startswith(f"procedure {procedure}("):
            for start in range(index + 1, len(lines)):
                if lines[start].strip() == switch:
                    return start
                if lines[start] == "end;":
                    break
    raise ParseError(f"{MODEL_FILE.name}: no '{switch}' in procedure {procedure}")


def parse_model(lines, start):
    """Blocks of a switch statement, its case arms and if branches."""
    where = MODEL_FILE.name
    root = Block(None, None, start + 1)
    # Stack of open constructs: ("switch", arm) or ("if", branch)
    stack = [("switch", None)]
    block = root

    def open_block(condition, line):
        return Block(block_parent(), condition, line)

    def block_parent():
        for kind, arm in reversed(stack):
            if arm is not None:
                return arm
        return root

    for number in range(start + 1, len(lines)):
        line = number + 1
        text = lines[number].strip()
        if not text:
            continue
        kind, arm = stack[-1]
        if text.startswith("--"):
            target = arm if arm is not None else block_parent()
            add_comment(target, text[2:].strip(), line, where)
            continue
        if text.startswith("switch "):
            stack.append(("switch", None))
            continue
        match = re.match(r"^case ([\w, ]+):$", text)
        if match and kind == "switch":
            stack[-1] = ("switch", None)
            stack[-1] = ("switch", open_block(None, line))
            continue
        if text == "else" and kind == "switch":
            stack[-1] = ("switch", None)
            stack[-1] = ("switch", open_block("else", line))
            continue
        if text == "endswitch;":
            stack.pop()
            if not stack:
                return root
            continue
        match = re.match(r"^if (.*) then$", text)
        if match:
            stack.append(("if", None))
            stack[-1] = ("if", open_block(match.group(1), line))
            continue
        match = re.match(r"^elsif (.*) then$", text)
        if match and kind == "if":
            stack[-1] = ("if", None)
            stack[-1] = ("if", open_block(match.group(1), line))
            continue
        if text == "else" and kind == "if":
            condition = negate(arm.condition, line, where)
            stack[-1] = ("if", None)
            stack[-1] = ("if", open_block(condition, line))
            continue
        if text == "endif;":
            stack.pop()
            continue
        if text.endswith(";") and not re.match(r"^(if|for|while|switch|case)\b", text):
            target = arm if arm is not None else block_parent()
            target.statements.append((text, None, line))
            continue
        raise ParseError(f"{where}:{line}: cannot read '{text}'")
    raise ParseError(f"{where}: switch not closed")


MODEL_STATEMENTS = [
    (r'^error ".*";$', [("error", "yes")]),
    (r"^SfUnique\(l, r\);$", [("sf", "U(R)")]),
    (r"^SfAdd\(r\);$", [("sf", "add R")]),
    (r"^SfRemove\(r\);$", [("sf", "remove R")]),
    (r"^SfFreeLine\(l\);$", [("sf", "I")]),
    (r"^SfDemoteOwner\(\);$", [("sf", "owner to S")]),
    (r"^SfFwdSharedDone\(l, r, h\.own_o\);$", [("sf", "add R, S unless the owner reports O")]),
    (r"^SlcInvalidate\(l\);$", [("slc", "invalidate")]),
    (r"^SlcReserve\(l, true\);$", [("slc", "fill dirty")]),
    (r"^SlcReserve\(l, false\);$", [("slc", "fill clean")]),
    (r"^SlcWriteNow\(l, h\.base\);$", [("slc", "fill dirty")]),
    (r"^SlcWriteBack\(l\);$", [("slc", "dirty copy to memory, kept clean")]),
    (r"^SlcWriteBackInv\(l\);$", [("slc", "dirty copy to memory, invalidated")]),
    (r"^mem\[l\] := h\.base;$", [("memory", "write")]),
    (r"^SendFwd\(sf\.owner, l, (FWD_SHARED|FWD_UNIQUE), r\);$",
     lambda m: [("snoops", f"{m.group(1)} to the owner"), ("data", "DATA_FWD")]),
    (r"^SendSnp\(sf\.owner, l, (ONCE|CLEAN)\);$",
     lambda m: [("snoops", f"{m.group(1)} to the owner")]),
    (r"^InvOthers\(l, r\);$", [("snoops", "INV to the others")]),
    (r"^InvAll\(l\);$", [("snoops", "INV to every holder")]),
    (r"^InvDataOthers\(l, r\);$", [("snoops", "INV_DATA to the owner, INV to the others")]),
    (r"^InvDataAll\(l\);$", [("snoops", "INV_DATA to the owner, INV to every holder")]),
    (r"^DatOut\(r, l, ([SEM]), HomeData\(l\)\);$", lambda m: [("grant", m.group(1))]),
    (r"^DatOut\(r, l, HomeDirty\(l\) \? M : E, HomeData\(l\)\);$",
     [("grant", "M if the SLC copy is dirty, else E")]),
    (r"^h\.grant := ([EM]);$", lambda m: [("grant", m.group(1))]),
    (r"^h\.grant := HomeDirty\(l\) \? M : E;$", [("grant", "M if the SLC copy is dirty, else E")]),
    # Responses, waits and data values, which the comparison leaves out
    (r"^(RspOut|IoRsp|IoDat|UpgradeFail)\(.*\);$", []),
    (r"^h\.(ack|wdata) := true;$", []),
    (r"^h\.hold := HOLD_\w+;$", []),
    (r"^h\.base := HomeData\(l\);$", []),
    (r"^(cover|assert) .*;$", []),
]
MODEL_CONDITION = {"!isundefined(h.base)": "with data", "isundefined(h.base)": "without data",
                   "!SlcHas(l)": "on an SLC miss", "SlcHas(l)": "on an SLC hit"}


def model_tokens(text, line):
    for pattern, tokens in MODEL_STATEMENTS:
        match = re.match(pattern, text)
        if match:
            return tokens(match) if callable(tokens) else list(tokens)
    raise ParseError(f"{MODEL_FILE.name}:{line}: no plan for '{text}'")


# -----------------------------------------------------------------------------
# Row plans
# -----------------------------------------------------------------------------

def row_blocks(root, excluded):
    """Every labelled block under root, and the excluded blocks counted."""
    found = []
    stack = [root]
    while stack:
        block = stack.pop()
        if block.excluded:
            excluded.append(block)
            continue
        if block.rows:
            found.append(block)
        stack.extend(block.children)
    return found


def collect(block, translate, conditions, where):
    """(qualifier, field, value) entries of a labelled block."""
    entries = []
    chain = []
    ancestor = block.parent
    while ancestor is not None:
        chain.append(ancestor)
        ancestor = ancestor.parent
    # Outer blocks first, so that inner assignments override
    for level, ancestor in enumerate(reversed(chain)):
        for statement in ancestor.statements:
            entries.extend(("", field, value, -1 - level) for field, value in
                           translate(statement))
    inner = [(block, "")]
    while inner:
        current, qualifier = inner.pop()
        for statement in current.statements:
            entries.extend((qualifier, field, value, 0) for field, value in translate(statement))
        for child in current.children:
            if child.rows or child.excluded:
                continue
            if child.condition not in conditions:
                raise ParseError(f"{where}:{child.line}: unknown condition '{child.condition}'")
            words = [word for word in (qualifier, conditions[child.condition]) if word]
            inner.append((child, " ".join(words)))
    return entries


def settle(entries, where, rows):
    """Keep the innermost entry of each field and qualifier."""
    chosen = {}
    for qualifier, field, value, level in entries:
        key = (qualifier, field)
        if key in chosen and chosen[key][1] == level and chosen[key][0] != value:
            raise ParseError(f"{where}: row {', '.join(rows)} sets {field} twice")
        if key not in chosen or level >= chosen[key][1]:
            chosen[key] = (value, level)
    return {key: value for key, (value, level) in chosen.items()}


def plan_of(lookup, completion, side):
    """Common plan of one row from its lookup and completion entries."""
    plan = {"error": "no", "snoops": "none", "grant": "none", "sf": "keep", "slc": "none",
            "completion": "none"}
    if lookup.get(("", "error")):
        plan["error"] = "yes"
    plan["snoops"] = lookup.get(("", "snoops"), "none")
    if plan["snoops"] == "owner":
        plan["snoops"] = lookup.get(("", "owner snoop"), "owner, opcode not set")
    plan["grant"] = lookup.get(("", "grant")) or "none"
    if lookup.get(("", "data")) == "DATA_FWD":
        plan["grant"] = "from the owner"
    plan["sf"] = lookup.get(("", "sf")) or "keep"
    slc = [value if not qualifier else f"{value} {qualifier}"
           for (qualifier, field), value in sorted(lookup.items())
           if field == "slc" and value]
    plan["slc"] = "; ".join(slc) or "none"
    if lookup.get(("", "memory")):
        plan["slc"] += "; line to memory"
    work = []
    for (qualifier, field), value in sorted(completion.items()):
        if field in ("data", "snoops", "owner snoop", "grant", "error", "complete") or not value:
            continue
        work.append(f"{field}{' ' + qualifier if qualifier else ''}: {value}")
    plan["completion"] = "; ".join(work) or "none"
    return plan


def rtl_plans(path):
    lines = path.read_text().splitlines()
    where = path.name
    excluded = []
    lookup_root = parse_rtl(lines, rtl_region(lines, "Decision table"), "lookup_row")
    complete_root = parse_rtl(lines, rtl_region(lines, "Completion table"), "complete_row")

    def translate(statement):
        field, value, line = statement
        return rtl_tokens(field, value, line)

    plans = {}
    passes = {}
    for block in row_blocks(lookup_root, excluded):
        entries = settle(collect(block, translate, RTL_CONDITION, where), where, block.rows)
        for row in block.rows:
            plans.setdefault(row, []).append(entries)
            passes[row] = entries.get(("", "complete"), "COMPLETE_NO")
    completions = {}
    for block in row_blocks(complete_root, excluded):
        entries = settle(collect(block, translate, RTL_CONDITION, where), where, block.rows)
        for row in block.rows:
            if row in completions:
                raise ParseError(f"{where}:{block.line}: row {row} has two completion blocks")
            completions[row] = entries
    result = {}
    problems = []
    for row, variants in plans.items():
        completion = completions.get(row, {})
        # A pass made only after a memory error is not in the model
        if passes[row] != "COMPLETE_YES" and any(value for key, value in completion.items()):
            problems.append(f"{row}: RTL completion entries without a completion pass")
        result[row] = [plan_of(lookup, completion, "rtl") for lookup in variants]
    for row in completions:
        if row not in plans:
            problems.append(f"{row}: RTL completion block without a decision row")
    return result, problems, len(excluded)


def model_plans(path):
    lines = path.read_text().splitlines()
    where = path.name
    excluded = []
    decide_root = parse_model(lines, model_region(lines, "Decide", "switch op"))
    complete_root = parse_model(lines, model_region(lines, "Complete", "switch chain[l][0].op"))

    def translate(statement):
        text, _, line = statement
        return model_tokens(text, line)

    plans = {}
    for block in row_blocks(decide_root, excluded):
        entries = settle(collect(block, translate, MODEL_CONDITION, where), where, block.rows)
        for row in block.rows:
            plans.setdefault(row, []).append(entries)
    completions = {}
    for block in row_blocks(complete_root, excluded):
        entries = settle(collect(block, translate, MODEL_CONDITION, where), where, block.rows)
        for row in block.rows:
            if row in completions:
                raise ParseError(f"{where}:{block.line}: row {row} has two completion blocks")
            completions[row] = entries
    if excluded:
        raise ParseError(f"{where}: the model has no excluded branches")
    result = {}
    problems = []
    for row, variants in plans.items():
        completion = completions.get(row, {})
        result[row] = []
        for lookup in variants:
            lookup = dict(lookup)
            # A row that snoops nobody completes in its decision step, and it
            # can only take the branch without snoop data
            if lookup.get(("", "snoops"), "none") == "none":
                done = {}
                for (qualifier, field), value in completion.items():
                    if qualifier in ("", "without data"):
                        lookup[("", field)] = value
                completion = done
            result[row].append(plan_of(lookup, completion, "model"))
    for row in completions:
        if row not in plans:
            problems.append(f"{row}: model completion block without a decision row")
    return result, problems


# -----------------------------------------------------------------------------
# Comparison
# -----------------------------------------------------------------------------

def row_key(row):
    match = re.match(r"^([A-Z])([0-9]+)(.*)$", row)
    return ("RUWAEOBCI".find(match.group(1)), int(match.group(2)), match.group(3))


def main(argv):
    rtl_path = Path(argv[1]) if len(argv) > 1 else RTL_FILE
    model_path = Path(argv[2]) if len(argv) > 2 else MODEL_FILE
    try:
        rtl, rtl_problems, excluded = rtl_plans(rtl_path)
        model, model_problems = model_plans(model_path)
    except (ParseError, OSError) as error:
        print(f"check_table: {error}")
        print("check_table: FAILED, a table could not be read")
        return 1

    differences = list(rtl_problems) + list(model_problems)
    for side, plans in (("RTL", rtl), ("model", model)):
        for row, variants in plans.items():
            for other in variants[1:]:
                for field in FIELDS:
                    if other[field] != variants[0][field]:
                        differences.append(f"{row}: {side} blocks of the row differ in {field}")
    for row in sorted(set(rtl) | set(model), key=row_key):
        if row not in model:
            differences.append(f"{row}: in the RTL only")
            continue
        if row not in rtl:
            differences.append(f"{row}: in the model only")
            continue
        for field in FIELDS:
            if rtl[row][0][field] != model[row][0][field]:
                differences.append(f"{row}: {field}: RTL '{rtl[row][0][field]}', "
                                   f"model '{model[row][0][field]}'")
    for line in differences:
        print(f"check_table: {line}")
    common = len(set(rtl) & set(model))
    if differences:
        print(f"check_table: FAILED, {len(differences)} differences over {common} rows")
        return 1
    print(f"check_table: passed, {common} rows agree ({excluded} RTL error branches "
          f"outside the model left out)")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))

#!/usr/bin/env python3
import re
import sys

DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|byte|int|integer|longint|shortint|input|output|inout|localparam|"
    r"parameter|typedef|module|endmodule|package|endpackage|import|export|function|endfunction|"
    r"task|endtask|genvar|interface|endinterface|modport|struct|enum|union|}|`)\b"
)
TYPED_DECLARATION = re.compile(
    r"^\w+(::\w+)?(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*(\s*,\s*\w+(\s*\[[^\]]*\])*)*\s*;$"
)
SKIP = re.compile(r"\b(assert|assume|cover|property|for)\b|\$(display|error|fatal|warning|info)")
CONTROL_NAME = re.compile(
    r"(valid|ready|rdy|grant|gnt|req|ack|stall|wait|freeze|kill|flush|state|enable|(\b|_)en(\b|_)|"
    r"sel|load|(\b|_)we(\b|_)|commit|busy|full|empty|hit|advance|mask|pop|push|"
    r"fire|start|done|hold|pending|take|match|win|adv|clear|redirect|illegal|fault|setup|free|"
    r"(\b|_)hs(\b|_))",
    re.IGNORECASE,
)
CONDITION_OPS = {"==/!=", "</>=", ">/<=", "if", "?:"}
COPY = re.compile(r"^(assign\s+)?[^=;()?]*[^=!<>\s]\s*<?=\s*(?P<value>[^;]+);$")
LITERAL = re.compile(r"'[01xXzZ{]|[A-Z_][A-Z0-9_]*$|\d|\w+'\(\d[\w']*\)$")
FLOP_TEMPLATE = re.compile(r"if\s*\(\s*!\s*\w*rst\w*\s*\)|\bbegin\s*:\s*g")


def code_mask(text):
    """Per character: nesting depth of ( [ {, bracket depth, and whether it is code."""
    depth = []
    bracket = []
    code = []
    level = 0
    square = 0
    in_string = False
    i = 0
    while i < len(text):
        ch = text[i]
        if not in_string and text.startswith("//", i):
            depth += [level] * (len(text) - i)
            bracket += [square] * (len(text) - i)
            code += [False] * (len(text) - i)
            break
        if ch == '"':
            in_string = not in_string
        is_code = not in_string and ch != '"'
        if is_code and ch in "([{":
            level += 1
            square += ch == "["
        depth.append(level)
        bracket.append(square)
        code.append(is_code)
        if is_code and ch in ")]}":
            level -= 1
            square -= ch == "]"
        i += 1
    return depth, bracket, code


def operand_is_constant(token):
    return bool(re.fullmatch(r"[A-Z_][A-Z0-9_]*|\d+|\d*'[sS]?[bdhBDH][0-9a-fA-F_xzXZ]+", token))


def left_token(text, i):
    j = i - 1
    while j >= 0 and text[j] == " ":
        j -= 1
    if j < 0 or text[j] in "(,=?:{[":
        return None
    k = j
    while k >= 0 and (text[k].isalnum() or text[k] in "_'"):
        k -= 1
    return text[k + 1 : j + 1]


def right_token(text, i):
    j = i + 1
    while j < len(text) and text[j] == " ":
        j += 1
    m = re.match(r"[\w']+", text[j:])
    return m.group(0) if m else ""


def swap_arms(text, q, depth, code):
    """cond ? a : b becomes cond ? b : a, when both arms end on this line."""
    base = depth[q]
    nested = 0
    colon = None
    for i in range(q + 1, len(text)):
        if not code[i]:
            continue
        if depth[i] < base:
            return None
        if depth[i] != base:
            continue
        if text[i] == "?":
            nested += 1
        elif text[i] == ":" and text[i - 1] not in "+-:" and text[i + 1 : i + 2] != ":":
            if nested == 0:
                colon = i
                break
            nested -= 1
    if colon is None:
        return None
    end = None
    for i in range(colon + 1, len(text)):
        if not code[i]:
            break
        if depth[i] < base or (depth[i] == base and text[i] in ";,"):
            end = i
            break
        if depth[i] == base and text[i] in ")]}":
            end = i
            break
    if end is None:
        return None
    true_arm = text[q + 1 : colon].strip()
    false_arm = text[colon + 1 : end].strip()
    if not true_arm or not false_arm or true_arm == false_arm:
        return None
    return text[: q + 1] + " " + false_arm + " : " + true_arm + text[end:]


def variants(text):
    depth, bracket, code = code_mask(text)
    n = len(text)
    out = []

    def at(i):
        return text[i] if 0 <= i < n else ""

    def put(op, i, length, new):
        out.append((op, text[:i] + new + text[i + length :]))

    for i in range(n):
        if not code[i]:
            continue
        ch, prev, nxt = text[i], at(i - 1), at(i + 1)
        two = text[i : i + 2]
        if two == "==" and prev not in "=!<>" and at(i + 2) != "=":
            put("==/!=", i, 2, "!=")
        elif two == "!=" and at(i + 2) != "=":
            put("==/!=", i, 2, "==")
        elif two == ">=" and prev not in "<>=":
            put("</>=", i, 2, "<")
        elif two == "<=" and prev not in "<>=" and depth[i] > 0:
            put(">/<=", i, 2, ">")
        elif ch == "<" and prev not in "<" and nxt not in "<=":
            put("</>=", i, 1, ">=")
        elif ch == ">" and prev not in ">-=" and nxt not in ">=":
            put(">/<=", i, 1, "<=")
        elif two == "&&":
            put("&&/||", i, 2, "||")
        elif two == "||":
            put("&&/||", i, 2, "&&")
        elif ch == "&" and prev != "&" and nxt not in "&=":
            put("&/|", i, 1, "|")
        elif ch == "|" and prev != "|" and nxt not in "|-=":
            put("&/|", i, 1, "&")
        elif ch in "+-" and prev not in "+-" and nxt not in "+-:=>" and bracket[i] == 0:
            left = left_token(text, i)
            right = right_token(text, i)
            if not ((left is None or operand_is_constant(left)) and operand_is_constant(right)):
                put("+/-", i, 1, "-" if ch == "+" else "+")
        elif ch == "!" and nxt != "=":
            put("drop ~/!", i, 1, "")
        elif ch == "~":
            put("drop ~/!", i, 1, "")
        elif ch == "?":
            swapped = swap_arms(text, i, depth, code)
            if swapped:
                out.append(("?:", swapped))

    for m in re.finditer(r"1'b[01]\b", text):
        if code[m.start()]:
            put("1'b0/1'b1", m.start(), 4, "1'b1" if m.group(0) == "1'b0" else "1'b0")

    for m in re.finditer(r"\bif\s*\(", text):
        start = m.end() - 1
        if not code[start]:
            continue
        close = next((j for j in range(start + 1, n) if code[j] and depth[j] == depth[start]
                      and text[j] == ")"), None)
        if close is not None:
            cond = text[start + 1 : close]
            out.append(("if", text[:start] + "(!(" + cond + "))" + text[close + 1 :]))

    # a plain copy of a signal, which no operator above changes, gets its value inverted
    copy = COPY.match(text.split("//")[0].rstrip())
    if not out and copy and not LITERAL.match(copy.group("value")):
        start = copy.start("value")
        operators = any(code[i] and depth[i] == 0 and text[i] in "^*/%<>"
                        for i in range(start, copy.end("value")))
        if not operators and not re.search(r"\b(inside|dist)\b", copy.group("value")):
            put("insert ~", start, 0, "~")
    return out


def assigned(code):
    lhs = re.match(r"^\s*(assign\s+|\w+:\s*)?([\w.\[\]: ]+?)\s*(<=|=)[^=]", code)
    return lhs.group(2) if lhs else None


# a line is control if it holds a condition or a select (if, case, ?:, a comparison), sets a
# flag to a 1-bit constant, assigns a signal named for a valid, ready, grant, stall, state,
# enable or select condition, or combines such signals with logical operators alone
def classify(text, ops, target):
    code = text.split("//")[0]
    if re.search(r"\b(if|case)\b", code) or ops & CONDITION_OPS:
        return "control"
    if re.search(r"(=|\breturn|^\w+:)\s*1'b[01]\s*[;,]?$", code.strip()):
        return "control"
    if CONTROL_NAME.search(target or code):
        return "control"
    bitwise = re.search(r"[-+~&|^]\s*[\w(]", code.replace("&&", "").replace("||", ""))
    logic_only = ops <= {"&&/||", "drop ~/!"} and not bitwise
    return "control" if logic_only and CONTROL_NAME.search(code) else "data"


# blank lines, comments, declarations, loop headers, lint sinks, the reset branch of a flop,
# generate conditions and assertions are never drawn, nor the logic under a "// checks"
# label, which only feeds assertions, nor the code that synthesis leaves out
def eligible(path):
    with open(path) as f:
        lines = f.read().split("\n")
    in_block = False
    in_checks = False
    macro_depth = 0
    statement = None
    conditions = []
    for number, raw in enumerate(lines, 1):
        text = raw.strip()
        directive = re.match(r"`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", text)
        if directive:
            kind, name = directive.groups()
            if kind in ("ifdef", "ifndef"):
                conditions.append([name, kind, False])
            elif kind == "endif":
                conditions.pop()
            else:
                conditions[-1][2] = True
            continue
        if any(name == "SYNTHESIS" and (kind == "ifndef") != in_else
               for name, kind, in_else in conditions):
            continue
        code = text.split("//")[0].rstrip()
        target = assigned(code) or statement
        statement = None if code.endswith((";", "begin", "end")) or not code else target
        if in_block:
            in_block = "*/" not in text
            continue
        if text.startswith("/*"):
            in_block = "*/" not in text
            continue
        if text == "// checks":
            in_checks = True
        if text.startswith("endmodule"):
            in_checks = False
        if text.startswith("`SMG_") or macro_depth > 0:
            _, _, is_code = code_mask(text)
            opened = sum(1 for i, c in enumerate(text) if is_code[i] and c == "(")
            closed = sum(1 for i, c in enumerate(text) if is_code[i] and c == ")")
            macro_depth += opened - closed
            continue
        if in_checks or not text or text.startswith("//") or "\t" in text:
            continue
        if DECLARATION.match(text) or TYPED_DECLARATION.match(text) or SKIP.search(text):
            continue
        if FLOP_TEMPLATE.search(text):
            continue
        if re.search(r"\bunused_\w*\s*=", text):
            continue
        found = variants(text)
        if not found:
            continue
        yield number, classify(text, {op for op, _ in found}, target), text


FOUR_TEST = re.compile(r"\b(BLOCKS|blocks)\s*==\s*4\b|(?<![!\w])four\b")
TWO_TEST = re.compile(r"\b(BLOCKS|blocks)\s*==\s*2\b")
BLOCK_BOUND = re.compile(r"\b(BLOCKS|blocks)\b")


def condition(code, start):
    """The text between the parenthesis that opens at or after start and the one that closes it."""
    open_at = code.find("(", start)
    if open_at < 0:
        return ""
    level = 0
    for i in range(open_at, len(code)):
        level += {"(": 1, ")": -1}.get(code[i], 0)
        if level == 0:
            return code[open_at + 1 : i]
    return code[open_at + 1 :]


# the lines of the four-block build: a line that tests the block count for four, a line in a
# branch that only the four-block build takes (an if on four, or the else of an if on two) and a
# line in a loop bounded by the block count, whose passes past the second only that build makes
def four_block(path):
    with open(path) as f:
        lines = f.read().split("\n")
    scopes = [(False, "plain")]
    opening = "plain"
    closed = "plain"
    statement = False
    for number, raw in enumerate(lines, 1):
        code = raw.split("//")[0].strip()
        if scopes[-1][0] or statement or FOUR_TEST.search(code):
            yield number
        if statement and code.endswith(";"):
            statement = False
        for token in re.finditer(r"\b(begin|end|else|if|for)\b", code):
            word = token.group(1)
            if word == "begin":
                scopes.append((scopes[-1][0] or opening in ("four", "loop", "else-two"), opening))
                opening = "plain"
            elif word == "end":
                closed = scopes.pop()[1] if len(scopes) > 1 else "plain"
                opening = "plain"
            elif word == "else":
                opening = "else-two" if closed == "two" else "plain"
            else:
                test = condition(code, token.end())
                if word == "for":
                    bound = test.split(";")[1] if test.count(";") == 2 else ""
                    opening = "loop" if BLOCK_BOUND.search(bound) else "plain"
                elif FOUR_TEST.search(test):
                    opening = "four"
                    rest = code[code.find(test, token.end()) + len(test) + 1 :].strip()
                    statement = not rest and not scopes[-1][0]
                elif TWO_TEST.search(test):
                    opening = "two"
                else:
                    opening = "plain"
        if code.endswith(";"):
            opening = "plain"


def main():
    if len(sys.argv) >= 3 and sys.argv[1] == "lines":
        for path in sys.argv[2:]:
            for number, kind, text in eligible(path):
                print(f"{path}\t{number}\t{kind}\t{text}")
    elif len(sys.argv) >= 3 and sys.argv[1] == "four":
        for path in sys.argv[2:]:
            for number in four_block(path):
                print(f"{path}\t{number}")
    elif len(sys.argv) == 3 and sys.argv[1] == "variants":
        for op, new in variants(sys.argv[2]):
            print(f"{op}\t{new}")
    else:
        sys.exit("usage: faults.py lines FILE... | faults.py four FILE... | faults.py variants TEXT")


if __name__ == "__main__":
    main()

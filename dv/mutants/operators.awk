# OPERATORS
function invert_condition(s) {
  if (s !~ /^(end else )?if \(.*\) begin$/) return ""
  sub(/if \(/, "if (!(", s)
  sub(/\) begin$/, ")) begin", s)
  return s
}

function swap_equality(s,    at) {
  at = match(s, /[!=]=[^=]/)
  if (!at || substr(s, at - 1, 1) ~ /[=!<>]/) return ""
  return substr(s, 1, at - 1) (substr(s, at, 1) == "=" ? "!" : "=") substr(s, at + 1)
}

function swap_and_or(s,    at) {
  if ((at = match(s, /&&|\|\|/)))
    return substr(s, 1, at - 1) (substr(s, at, 1) == "&" ? "||" : "&&") substr(s, at + 2)
  if ((at = match(s, / [&|] /)))
    return substr(s, 1, at) (substr(s, at + 1, 1) == "&" ? "|" : "&") substr(s, at + 2)
  return ""
}

function flip_constant(s,    at) {
  if ((at = match(s, /1'b[01]/)))
    return substr(s, 1, at + 2) (substr(s, at + 3, 1) == "0" ? "1" : "0") substr(s, at + 4)
  if ((at = match(s, /[ (=?:]'[01][;), ]/)))
    return substr(s, 1, at + 1) (substr(s, at + 2, 1) == "0" ? "1" : "0") substr(s, at + 3)
  return ""
}

function drop_enable_term(s,    at) {
  if (s !~ /=/ || s ~ /\|\|/) return ""
  at = match(s, / && [!~]?[A-Za-z_][A-Za-z0-9_.]*(\[[^]]*\])?;$/)
  if (!at) return ""
  return substr(s, 1, at - 1) ";"
}

# Comparisons are looked for right of a nonblocking assignment, so its <= is
# never taken for one.
function compare_start(s,    at) {
  at = match(s, /^[A-Za-z_]([A-Za-z0-9_.]|\[[^]]*\])* +<= /)
  return at ? RLENGTH + 1 : 1
}

function swap_less_equal(s,    start, rest, at) {
  start = compare_start(s)
  rest = substr(s, start)
  if (!(at = match(rest, / [<>]=? /))) return ""
  at += start - 1
  if (substr(s, at + 2, 1) == "=")
    return substr(s, 1, at + 1) substr(s, at + 3)
  return substr(s, 1, at + 1) "=" substr(s, at + 2)
}

function off_by_one_compare(s,    start, rest, at, operand) {
  start = compare_start(s)
  rest = substr(s, start)
  if (!(at = match(rest, / ([=!]=|[<>]=?) [A-Za-z0-9_'.]+[;) ]/))) return ""
  at += start - 1
  operand = substr(s, at, RLENGTH - 1)
  sub(/ [^ ]+$/, "", operand)
  rest = substr(s, at + length(operand) + 1)
  match(rest, /^[A-Za-z0-9_'.]+/)
  return substr(s, 1, at + length(operand)) "(" substr(rest, 1, RLENGTH) " + 1'b1)" substr(rest, RLENGTH + 1)
}

# CONTROL OR DATA
# Conditions are control. Otherwise the last word of the target's name
# decides (valid in request_valid_q), then the whole line.
function logic_class(s,    target, control) {
  control = "valid|ready|enable|state|count|pointer|full|empty|push|pop|grant|request|advance|ack|nack|pending|lock|commit|busy|stall|pause|credit|hit|match|last|first|done|restart|take|free|retire|error|irq|winner|window|eligible|candidate|landed|equal|handshake|hold|blocked|wait|room"
  if (s ~ /^(end else )?if \(/) return "control"
  target = tolower(s)
  sub(/^assign /, "", target)
  sub(/ +[|&]?<?= .*/, "", target)
  gsub(/\[[^]]*\]/, "", target)
  sub(/.*\./, "", target)
  sub(/_(q|d|c[0-9]+)$/, "", target)
  sub(/.*_/, "", target)
  if (target ~ ("^(" control ")$")) return "control"
  if (target ~ /^(data|addr|address|payload|strobe|word|tag|index|partition|way|mask|source|cause|key|value|info|storage|cluster|slice|id|line|size|resp)$/)
    return "data"
  if (s ~ control) return "control"
  return "data"
}

# LINES
{
  s = $0
  sub(/^[ \t]+/, "", s)
  sub(/[ \t]+$/, "", s)
  # Reset values of data registers are left out, because a pipeline rarely
  # shows them and such faults are mostly equivalent.
  if (s ~ /^end/) in_reset = 0
  if (s ~ /rst_n/) { in_reset = s ~ /^if \(!rst_n\)/; next }
  if (s == "" || s ~ /\/\/|\/\*|\$|\t|begin :/) next
  if (s ~ /^(module|import|input|output|inout|logic|wire|localparam|parameter|typedef|genvar|for|function|end|begin|case|default|always)/) next

  count = 0
  if ((t = invert_condition(s)) != "") result[++count] = t
  if ((t = swap_equality(s)) != "") result[++count] = t
  if ((t = swap_and_or(s)) != "") result[++count] = t
  if ((t = flip_constant(s)) != "") result[++count] = t
  if ((t = drop_enable_term(s)) != "") result[++count] = t
  if ((t = swap_less_equal(s)) != "") result[++count] = t
  if ((t = off_by_one_compare(s)) != "") result[++count] = t
  if (count == 0) next

  # The line number picks one of the faults that apply, so a draw repeats.
  class = logic_class(s)
  if (in_reset && class == "data") next
  printf "%s\t%d\t%s\t%s\t%s\t%s\n", file, FNR, class, s, result[FNR % count + 1], test
}

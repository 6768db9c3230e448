# Lists every fault of the operator list that applies to a line of a unit file,
# one line per fault: file, line, kind, operator, old text, new text.

function trim(s) {
  sub(/^[ \t]+/, "", s)
  sub(/[ \t]+$/, "", s)
  return s
}

function char_at(s, p) {
  return (p < 1 || p > length(s)) ? "" : substr(s, p, 1)
}

# Context rule of an operator at position p, so that == is not read inside
# <=, & not inside && and so on
function fits(op, s, p, len,    prev, next1) {
  prev = char_at(s, p - 1)
  next1 = char_at(s, p + len)
  if (op == "eq")   return prev !~ /[=!<>]/ && next1 != "="
  if (op == "ne")   return next1 != "="
  if (op == "and")  return prev != "&" && next1 != "&"
  if (op == "or")   return prev != "|" && next1 != "|"
  if (op == "le")   return prev != "<" && next1 != "="
  if (op == "lt")   return prev != "<" && next1 !~ /[<=]/
  if (op == "gt")   return prev !~ /[>=-]/ && next1 !~ /[>=]/
  if (op == "ge")   return prev != ">" && next1 != "="
  if (op == "add")  return prev != "+" && next1 !~ /[+:=]/
  if (op == "sub")  return prev != "-" && next1 !~ /[->:=]/
  if (op == "zero" || op == "one") return prev !~ /[0-9A-Za-z_']/ && next1 !~ /[0-9_]/
  if (op == "not")  return next1 != "="
  if (op == "inv")  return prev != "^" && next1 !~ /[&|^]/
  if (op == "bor")  return prev !~ /[|~]/ && next1 !~ /[|=>-]/
  if (op == "band") return prev !~ /[&~]/ && next1 !~ /[&=]/
  return 0
}

function emit(op, new_code) {
  printf "%s\t%d\t%s\t%s\t%s\t%s\n", FILENAME, FNR, kind, op, trim($0), trim(new_code suffix)
}

# Faults are placed on the driving side only: a condition, or the right side of
# an assignment. A fault on the left side mostly leaves a net undriven.
function apply_all(from,    i, k, p, len, tok, rest, name) {
  for (k = 1; k <= nops; k++) {
    tok = op_tok[k]
    len = length(tok)
    for (p = from; p <= length(code) - len + 1; p++) {
      if (substr(code, p, len) == tok && fits(op_name[k], code, p, len)) {
        emit(op_name[k], substr(code, 1, p - 1) op_new[k] substr(code, p + len))
      }
    }
  }

  # Index plus one, on a plain loop or port index
  for (p = from; p <= length(code); p++) {
    if (substr(code, p, 1) != "[") continue
    rest = substr(code, p + 1)
    i = index(rest, "]")
    if (i < 2) continue
    name = substr(rest, 1, i - 1)
    if (name ~ /^[a-z][a-z0-9_]*$/) {
      emit("idx", substr(code, 1, p) name "+1" substr(code, p + 1 + length(name)))
    }
  }
}

# Name that a line drives (the left side of an assignment, a port of an
# instance or the function of a return), with the position where its driving
# side starts in drive_at
function driven_name(s,    p, prefix, c, q, depth) {
  drive_at = 0
  if (s ~ /^[ \t]*\.[A-Za-z_][A-Za-z0-9_]*[ \t]*\(/) {
    drive_at = index(s, "(")
    s = trim(s)
    return substr(s, 2, index(s, "(") - 2)
  }
  if (s ~ /^[ \t]*return[ \t]/) {
    drive_at = index(s, "return") + 6
    return function_name
  }
  for (p = 1; p <= length(s); p++) {
    c = substr(s, p, 1)
    if (c == "[") depth++
    if (c == "]") depth--
    if ((c == "(" || c == "?") && depth == 0) return ""
    if (c != "=") continue
    q = char_at(s, p - 1)
    if (char_at(s, p + 1) == "=" || q == "!" || q == ">" || q == "=") return ""
    prefix = substr(s, 1, (q == "<" || q == "|" || q == "&") ? p - 2 : p - 1)
    sub(/^[ \t]*assign[ \t]+/, "", prefix)
    drive_at = p + 1
    return trim(prefix)
  }
  return ""
}

# Bare signal name: no indices, no interface or structure prefix
function base_name(s) {
  while (match(s, /\[[^][]*\]/)) s = substr(s, 1, RSTART - 1) substr(s, RSTART + RLENGTH)
  sub(/.*\./, "", s)
  return s
}

# Conditions, enables, state, handshake, credit and arbitration logic are
# control. Flit fields, payload selects, indices and data counters are data.
function kind_of(name) {
  if (name == "if") return "control"
  name = base_name(name)
  if (index(" " data_in_file " ", " " unit ":" name " ") > 0) return "data"
  if (name ~ control_names) return "control"
  return "data"
}

BEGIN {
  nops = split("eq ne and or le lt gt ge add sub zero one not inv bor band", op_name, " ")
  split("== != && || <= < > >= + - 1'b0 1'b1 ! ~ | &", op_tok, " ")
  split("!= == || && < <= >= > - + 1'b1 1'b0 _ _ & |", op_new, " ")
  for (k = 1; k <= nops; k++) if (op_new[k] == "_") op_new[k] = ""

  # Names that mean data in one unit only: the error counters and the queued
  # management request
  data_in_file = "fa_mgmt_errors:count fa_mgmt_responder:request"

  control_names = "valid|ready|take|accept|grant|request|enable|_en$|live|cred|refill|spend|" \
      "overflow|mark|bubble|room|full|empty|push|pop|busy|lock|pend|depart|mask|tok|hold|" \
      "wait|done|start|release|fire|^ce$|_ce$|^we$|_we$|eligible|has_|first|second_|free|ride|" \
      "chosen|choice|users|pick|turn|timeout|timed_out|error|abort|access|write_ok|allow|" \
      "blocked|dead|retire|reject|refused|emit|deliver|order_|owner|off$|_on$|sent|dep|" \
      "hit|head|occ|routed|^send$|cmd_read|cmd_write|cmd_accept|load|stage|arr_take|" \
      "arr_vc_ok|merge_q|via|^is_|in_table|read_only|outside|stray|found|match|sel_valid|" \
      "sel_q|lookup|rsp_q|arrive|rule|repeat|router_empty|ctrl|clear|resp|prefer|" \
      "no_branch|table_busy|pslverr|pready|status_enable|candidate|result|upper|rr_|" \
      "enabled|arrival|waiting|mapped|^count$|spike|_ok$|write$|mgmt_slot|_new$|from_remote|older|" \
      "ej_cnt|return_"
}

FNR == 1 {
  pending = ""
  function_name = ""
  unit = FILENAME
  sub(/.*\//, "", unit)
  sub(/\.sv$/, "", unit)
}

{
  code = $0
  c = index(code, "//")
  if (c > 0) code = substr(code, 1, c - 1)
  sub(/[ \t]+$/, "", code)
  suffix = substr($0, length(code) + 1)
  if (trim(code) == "") next

  if (code ~ /^[ \t]*function[ \t]/) {
    function_name = code
    sub(/\(.*/, "", function_name)
    sub(/.*[ \t]/, "", function_name)
  }

  # A case item label is not part of the statement
  label = 0
  if (code ~ /^[ \t]*[A-Za-z_][A-Za-z0-9_, ]*:[ \t]/ && code !~ /^[ \t]*[A-Za-z_][A-Za-z0-9_]*::/) {
    label = index(code, ":")
  }

  # Statement that this line continues
  condition = (code ~ /^[ \t]*(end[ \t]+)?(else[ \t]+)?if[ \t]*\(/ || code ~ /^[ \t]*(unique[ \t]+)?case[ \t]*\(/)
  name = driven_name(substr(code, label + 1))
  if (condition) {
    driver = "if"
    from = 1
  } else if (name != "") {
    driver = name
    from = label + drive_at
  } else {
    driver = pending
    from = 1
  }
  ends = (code ~ /;[ \t]*$/ || code ~ /(begin|end)[ \t]*$/ || condition && code ~ /\)[ \t]*$/)
  pending = ends ? "" : driver

  # Lines that hold no logic of their own
  if (!condition && code ~ /^[ \t]*(module|endmodule|import|parameter|localparam|typedef|genvar|function|endfunction|task|endtask|input|output|inout|logic|wire|reg|bit|int|integer|always|always_ff|always_comb|for|end|begin|else|default)([ \t(;:]|$)/) next
  if (code ~ /^[ \t]*[a-z_]+_t[ \t]/ || code ~ /^[ \t]*[a-z_]+_if(\.[a-z_]+)?[ \t]/) next
  if (code ~ /[$"`]/ || code ~ /unused/ || driver == "") next
  if (code ~ /^[ \t]*[A-Za-z_][A-Za-z0-9_]*[ \t]*(#[ \t]*)?\([ \t]*$/) next

  kind = kind_of(driver)
  apply_all(from)
}

#!/bin/bash
# Check every Murphi model with rumur, usage: model/run_models.sh [build directory]

build=${1:-/tmp/build_model}
here=$(dirname "$0")
limit=300
passed=0
failed=0

command -v rumur > /dev/null || { echo "rumur not found"; echo "0 passed, 1 failed"; exit 1; }
mkdir -p "$build"

# check NAME FILE EXPECT: an empty EXPECT means no error may be found, otherwise
# the checker must stop with a message that matches the extended regular
# expression EXPECT
check() {
  local name=$1 file=$2 expect=$3
  local log="$build/$name.log" start status seconds states verdict left

  start=$(date +%s)
  rumur --threads 2 "$file" --output "$build/$name.c" > "$build/$name.gen" 2>&1 \
    && gcc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread \
    && timeout "$limit" stdbuf -oL "$build/$name" --colour off > "$log" 2>&1
  status=$?
  seconds=$(( $(date +%s) - start ))
  states=$(grep -E '^[[:space:]]+[0-9]+ states' "$log" 2> /dev/null | sed 's/^[[:space:]]*//')

  # A checker stopped by the limit prints no total, so we report how far it got.
  # The output is line buffered to keep its progress lines.
  if [ "$status" -eq 124 ]; then
    verdict="FAIL (over $limit s)"
    states=$(grep -E 'states explored' "$log" | tail -1 | sed -E 's/.* ([0-9]+) states explored.*/\1/')
    left=$(grep -E 'constraints remaining|liveness constraints proved' "$log" | tail -1 | sed -E 's/.* ([0-9]+) (constraints )?remaining.*/\1/')
    if [ -n "$left" ]; then
      states="search done past ${states:-0} states, $left liveness constraints unproved"
    else
      states="${states:-0} states explored"
    fi
  elif [ -z "$expect" ]; then
    if [ "$status" -eq 0 ] && grep -q "No error found" "$log"; then
      verdict="PASS"
    else
      verdict="FAIL (exit $status, see $log)"
    fi
  elif [ "$status" -ne 0 ] && grep -qE "$expect" "$log"; then
    verdict="PASS (fails as expected: $expect)"
  else
    verdict="FAIL (expected \"$expect\", exit $status, see $log)"
  fi

  case "$verdict" in
    PASS*) passed=$((passed + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
  echo "$name: $verdict, $seconds s, $states"
}

# variant NAME SED EXPECT: the message model with its constants rewritten
variant() {
  sed -e "$2" "$here/flush_msgs.m" > "$build/flush_msgs_$1.m"
  check "flush_msgs_$1" "$build/flush_msgs_$1.m" "$3"
}

check flush_msgs "$here/flush_msgs.m" ""
check flush_pipe "$here/flush_pipe.m" ""

# Older emission rule on the mesh: an output sends its next token once it has
# sent the previous one, whether or not its router has retired
variant old_rule 's/^  RunRing2: true;/  RunRing2: false;/; s/^  RunRing3: true;/  RunRing3: false;/; s/^  EmitRouterParity: true;/  EmitRouterParity: false;/' \
  "token sent on a stale flag"

# The mesh without tile 3, where tile 2 cannot route to tile 1
variant bent 's/^  RunRing2: true;/  RunRing2: false;/; s/^  RunRing3: true;/  RunRing3: false;/; s/^  RunMesh: true;/  RunMesh: false;/; s/^  RunBent: false;/  RunBent: true;/' \
  'invariant "two steps at most" failed'

# pipe_variant NAME SED EXPECT: the pipeline model with its constants rewritten
pipe_variant() {
  sed -e "$2" "$here/flush_pipe.m" > "$build/flush_pipe_$1.m"
  check "flush_pipe_$1" "$build/flush_pipe_$1.m" "$3"
}

# The flush unit does not count a nominated spike as waiting, so a token leaves
# ahead of it
pipe_variant nominated_not_waiting 's/^  NominatedWaits: true;/  NominatedWaits: false;/' \
  "ahead of a waiting spike"

# The output stage does not ignore a nomination of the slot it granted in the
# cycle before, which the input stage made before the grant cleared the branch
pipe_variant no_ignore 's/^  IgnoreGranted: true;/  IgnoreGranted: false;/' \
  "freed slot|branch already sent"

# The output stage trusts the room seen at nomination
pipe_variant hint_room 's/^  ExactRoom: true;/  ExactRoom: false;/' \
  "branch sent without room"

# VC2 critical bubble on one ring
check vc2_bubble "$here/vc2_bubble.m" ""

# vc2_variant NAME SED EXPECT: the VC2 model with its constants rewritten
vc2_variant() {
  sed -e "$2" "$here/vc2_bubble.m" > "$build/vc2_bubble_$1.m"
  check "vc2_bubble_$1" "$build/vc2_bubble_$1.m" "$3"
}

# Two credits per link on the ring of 2 (the ring of 3 takes too long with two)
vc2_variant credits2 's/^  Credits: 1;/  Credits: 2;/; s/^  QueueLength: 2;/  QueueLength: 3;/; s/^  RunRing3: true;/  RunRing3: false;/' ""

# No handoff: the output holding the mark as its only credit never lets a flit
# enter while the ring is idle
vc2_variant no_handoff 's/^  Handoff: true;/  Handoff: false;/' "deadlock"

# An acknowledgement releases the mark even when the mark went round the ring
# of 2 while the request was out
vc2_variant no_stale 's/^  StaleCheck: true;/  StaleCheck: false;/' 'invariant "ring keeps a mark" failed'

# An output that asks itself does not serve, and crossing requests wait forever
vc2_variant serve_wait 's/^  ServeAsking: true;/  ServeAsking: false;/' "deadlock"

# VC2 mark handoff on a ring of 2, cycle by cycle
check vc2_handoff "$here/vc2_handoff.m" ""

# handoff_variant NAME SED EXPECT: the handoff model with its constants rewritten
handoff_variant() {
  sed -e "$2" "$here/vc2_handoff.m" > "$build/vc2_handoff_$1.m"
  check "vc2_handoff_$1" "$build/vc2_handoff_$1.m" "$3"
}

# Two credits per link, where a straight flit can meet a reserved credit and
# a release can fall in the cycle of an entering send
handoff_variant credits2 's/^  Credits: 1;/  Credits: 2;/' ""

# An acknowledgement one cycle slower than the request, so that both can reach
# an output in one cycle
handoff_variant slow_ack 's/^  SlowAck: false;/  SlowAck: true;/' ""

# No reservation and no room hint: the mark passes to and fro while both
# outputs have a flit waiting to enter
handoff_variant no_reserve 's/^  Reserve: true;/  Reserve: false;/' 'invariant "handback bound" failed'

# The room hint without the reservation: a spike that wins the output in the
# one cycle after the release lets the freed credit go back downstream
handoff_variant hint_only 's/^  Reserve: true;/  Reserve: false;/; s/^  Hint: false;/  Hint: true;/' \
  'invariant "handback bound" failed'

# Any entering send ends the reservation: a release in the cycle of a send on
# another credit frees a credit that the next request takes while a second
# entering flit still waits
handoff_variant send_clears 's/^  Credits: 1;/  Credits: 2;/; s/^  SendClears: false;/  SendClears: true;/' \
  'invariant "handback bound" failed'

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

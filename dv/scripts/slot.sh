#!/usr/bin/env bash
# usage: slot.sh COMMAND...
# Runs the command on one of the SLOTS job slots in SLOT_DIR, once one is free. Steps that run side
# by side share the slots, so together they run no more jobs than there are slots. Without
# SLOT_DIR the command runs at once.
[ -n "${SLOT_DIR:-}" ] || exec "$@"
mkdir -p "$SLOT_DIR"

# Waiters queue on one lock, in the order they came, and the waiter at the head takes the first
# slot to come free. The command keeps its slot's lock open on descriptor 8 until it exits.
exec 9>"$SLOT_DIR/queue"
flock 9
while :; do
  for slot in $(seq "${SLOTS:-1}"); do
    exec 8>"$SLOT_DIR/$slot"
    if flock -n 8; then
      exec 9>&-
      exec "$@"
    fi
  done
  sleep 0.2
done

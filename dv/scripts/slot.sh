#!/usr/bin/env bash
# usage: slot.sh COMMAND...
# Runs the command on one of the SLOTS job slots in SLOT_DIR, once one is free. Steps that run side
# by side share the slots, so together they run no more jobs than there are slots. Without
# SLOT_DIR the command runs at once.
[ -n "${SLOT_DIR:-}" ] || exec "$@"
mkdir -p "$SLOT_DIR"

# Status 250 is flock's own answer that the slot is taken.
while :; do
  for slot in $(seq "${SLOTS:-1}" | shuf); do
    flock -n -E 250 "$SLOT_DIR/$slot" "$@"
    status=$?
    [ "$status" = 250 ] || exit "$status"
  done
  sleep 1
done

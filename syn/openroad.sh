# OpenROAD run of the report scripts

# Run a Tcl script and keep the output in log. Print the first error lines
# and return nonzero when there are any.
run_openroad() {
  log="$(openroad -no_init -exit "$1" 2>&1)" || true
  if grep -qE "^\[?ERROR|^Error" <<< "$log"; then
    grep -E "^\[?ERROR|^Error" <<< "$log" | head -5
    return 1
  fi
}

# Size parameters of a unit

# Print the minimum sizes of the parameters that a unit declares
unit_params() {
  local source_file=$1 name
  local -A size=([NUM_SESSIONS]=64 [NUM_INSTRUMENTS]=1024 [NUM_ORDERS]=4096)
  for name in NUM_SESSIONS NUM_INSTRUMENTS NUM_ORDERS; do
    if grep -Eq "parameter +$name\b" "$source_file"; then
      printf '%s %s ' "$name" "${size[$name]}"
    fi
  done
}

# Read a list of known results, one "name<TAB>reason" per line, with # comments

# Print the names of a list, one a line; a missing list has none
known_names() {
  [ -r "$1" ] || return 0
  awk '/^[[:space:]]*(#|$)/ { next } { print $1 }' "$1"
}

# Print the reason given for one name
known_reason() {
  [ -r "$1" ] || return 0
  awk -v name="$2" '/^[[:space:]]*(#|$)/ { next } $1 == name { sub(/^[^[:space:]]+[[:space:]]+/, ""); print; exit }' "$1"
}

# Succeed when a name is in the list
known_has() {
  known_names "$1" | grep -qxF -- "$2"
}

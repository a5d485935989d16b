# Read a list of known results, one "name<TAB>reason" per line, with # comments

# Print the names of a list, one a line; a missing list has none
known_names() {
  [ -r "$1" ] || return 0
  awk '/^[[:space:]]*(#|$)/ { next } { print $1 }' "$1"
}

# Succeed when a name is in the list
known_has() {
  known_names "$1" | grep -qxF -- "$2"
}

#!/usr/bin/env bash
# Print the source files of a .f list, following nested -f lists
expand() {
  while read -r line; do
    case "$line" in
      ''|'//'*|'#'*|+define+*) ;;
      -f\ *) expand "${line#-f }" ;;
      *) echo "$PWD/$line" ;;
    esac
  done < "$1"
}
expand "$1" | tr '\n' ' '

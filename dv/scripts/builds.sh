# sourced by lint.sh and elab.sh

BUILDS_FILE=${BUILDS_FILE:-rtl/builds.txt}

# print "top list..." for every build
read_builds() {
  [[ -f $BUILDS_FILE ]] || { echo "missing $BUILDS_FILE" >&2; return 1; }
  sed -e 's/#.*//' -e 's/[[:space:]]\+/ /g' -e 's/^ //' -e 's/ $//' "$BUILDS_FILE" | grep -v '^$' || true
}

# print the source files of one .f, nested lists included
expand_filelist() {
  local list=$1 line
  [[ -f $list ]] || { echo "missing file list $list" >&2; return 1; }
  while IFS= read -r line || [[ -n $line ]]; do
    line=${line%%//*}
    read -r line <<<"$line" || true
    case $line in
      "") ;;
      "-f "*) expand_filelist "${line#-f }" || return 1 ;;
      [-+]*) ;;
      *)
        [[ -f $line ]] || { echo "missing source $line (listed in $list)" >&2; return 1; }
        echo "$line"
        ;;
    esac
  done <"$list"
}

# print the deduplicated sources of a build's lists, in order
build_sources() {
  local list
  for list in "$@"; do
    expand_filelist "$list" || return 1
  done | awk '!seen[$0]++'
}

#!/usr/bin/env bash
# ============================================================================
# plant_faults.sh
# Shows every model property failing on a planted fault
# ============================================================================

# Usage: plant_faults.sh BUILD_DIR
# Each fault is one substitution in a copy of a model. The copy must fail
# with the message given beside the fault, so a property that cannot fail is
# reported as an error.

set -u

here=$(cd "$(dirname "$0")" && pwd)
build=$1
mkdir -p "$build"
build=$(cd "$build" && pwd)
rumur=${RUMUR:-rumur}
cc=${CC:-gcc}
failed=0

# plant NAME MODEL PERL_SUBSTITUTION EXPECTED_MESSAGE
plant() {
  local name=$1 model=$2 change=$3 expected=$4
  local copy=$build/plant_$name.m
  perl -0pe "$change" "$here/$model" > "$copy"
  if cmp -s "$copy" "$here/$model"; then
    echo "  $name: substitution matched nothing"
    failed=1
    return
  fi
  if ! "$rumur" --threads 2 --colour off "$copy" -o "$build/plant_$name.c" > /dev/null ||
    ! "$cc" -O2 -mcx16 -o "$build/plant_$name" "$build/plant_$name.c" -lpthread; then
    echo "  $name: does not build"
    failed=1
    return
  fi
  "$build/plant_$name" > "$build/plant_$name.log" 2>&1
  if grep -q -e "$expected" "$build/plant_$name.log"; then
    printf '  %-28s caught: %s\n' "$name" "$expected"
  else
    printf '  %-28s MISSED: %s\n' "$name" "$expected"
    failed=1
  fi
}

# ----------------------------------------------------------------------------
# Message model
# ----------------------------------------------------------------------------
plant no_count_check align_messages.m \
  's/if seen\[p\] \| tag.count != first then/if seen[p] then/' \
  'aligned on unequal counts'
plant no_release align_messages.m \
  's/if view\[p\].state != LOCKED \| !view\[p\].released then/if view[p].state != LOCKED then/' \
  'aligned on a stale tag'
plant unlock_kept align_messages.m \
  's/case ALIGNED:\n        command_search\(\);/case ALIGNED:\n        control := ALIGNED;/' \
  'aligned only while the view shows every lane locked'
plant command_ignored align_messages.m \
  's/lock\[p\].commanded := false;\n    lock_to_search\(p\);/lock[p].commanded := false;/' \
  'answer to a search command not in search'
plant confirm_skipped align_messages.m \
  's/lock\[p\].state := CONFIRMING;/lock[p].state := LOCKED;/' \
  'lock not entered from confirm'
plant release_lost align_messages.m \
  's/if message.answer then\n      view\[p\].released := true;/if message.answer then\n      view[p].released := false;/' \
  'alignment is found again'

# ----------------------------------------------------------------------------
# Pipeline model
# ----------------------------------------------------------------------------
plant read_one_lane align_pipeline.m \
  's/if fill\[p\] = 0 then/if fill[0] = 0 then/' \
  'read of an empty FIFO'
plant pipeline_no_count align_pipeline.m \
  's/if seen\[p\] \| tags\[p\].count != first then/if seen[p] then/' \
  'aligned on different markers'
plant no_overflow align_pipeline.m \
  's/overflow := true;/overflow := false;/' \
  'write overtakes the read pointer'
plant shallow_fifo align_pipeline.m \
  's/DEPTH      : 4;/DEPTH      : 3;/' \
  'FIFO holds DEPTH words from the tag at alignment'
plant prime_kept align_pipeline.m \
  's/if fetch then\n        prime := false;\n      end;//' \
  'reads stall with every lane valid'
plant tag_after_marker align_pipeline.m \
  's/lock\[p\].tag.address := lock\[p\].address;/lock[p].tag.address := (lock[p].address + 1) % DEPTH;/' \
  'first aligned word not a marker'
plant window_open align_pipeline.m \
  's/if !success & timer = SKEW then\n          failed := true;\n        end;//' \
  'skew window overrun'
plant equal_counts_refused align_pipeline.m \
  's/tags\[p\].count != first then/tags[p].count = first then/; s/^cover .*\n//mg' \
  'alignment is found again'

exit $failed

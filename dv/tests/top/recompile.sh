#!/bin/bash
# usage: recompile.sh <verilated out dir> <new out dir> <build> <compiler options...>
# copies a model verilated by buildcost.py --verilate-only and compiles it with
# the given options in place of its -CFLAGS, with make -j 2 and no compiler cache
set -e
src=$1; dst=$2; b=$3; shift 3
mkdir -p $dst/$b
rm -rf $dst/$b/sim
cp -a $src/$b/sim $dst/$b/sim
cp $src/$b/build.log $dst/$b/verilate.log
cd $dst/$b/sim
rm -f *.o *.a *.d *.gch avr_rxdsp
python3 - "$@" <<'PY'
import re,sys
s=open('Vtop.mk').read()
s=re.sub(r'VM_USER_CFLAGS = \\\n(?:[ \t].*\\\n)*', lambda m: 'VM_USER_CFLAGS = \\\n' + ''.join('  %s \\\n' % a for a in sys.argv[1:]), s)
open('Vtop.mk','w').write(s)
PY
grep -A3 "^VM_USER_CFLAGS" Vtop.mk | head -4
export CCACHE_DISABLE=1 TMPDIR=/tmp
/usr/bin/time -f "cxx: %e s wall, %U+%S s CPU" make -j2 -f Vtop.mk VM_TRACE=0 > ../cxx.log 2>&1 || { tail ../cxx.log; exit 1; }
tail -1 ../cxx.log

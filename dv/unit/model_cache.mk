# Once a model has linked, its generated C++, objects and precompiled headers are deleted and
# the list of files that the simulator read is kept beside the binary. A build is then skipped
# while its command and every listed file are unchanged, because a rebuild starts from nothing.
# A rebuild starts in an empty folder, because a build stopped part way can leave a precompiled
# header that make takes as current.
MODEL_FUNCTIONS := \
  signature() { { echo "$$1"; xargs -r cat < $$2/inputs; } | md5sum; }; \
  current() { test -x $$2/$$3 -a -s $$2/inputs -a -s $$2/built && \
    test "$$(cat $$2/built)" = "$$(signature "$$1" $$2)"; }; \
  clear_generated() { find $$1 -maxdepth 1 -type f \( -name '*.[oadh]' -o -name '*.gch' \
    -o -name '*.cpp' -o -name '*.mk' -o -name '*__verFiles.dat' \) -delete; }; \
  prune() { sed 's/^.* : //' $$2/*__ver.d | tr ' ' '\n' | grep . | sort -u > $$2/inputs && \
    clear_generated $$2 && \
    signature "$$1" $$2 > $$2/built; };

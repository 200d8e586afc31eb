# =============================================================================
# equiv_shared.mk : shared units against their IPv4 originals
# =============================================================================

# Included by the main Makefile after tools/tools.mk, whose synthesis,
# reference and job commands it reuses.

# A unit job is the chain's unit job with the checker's report and, where the
# designs differ, the waves of the difference written beside it.
# $(1) job file, $(2) top, $(3) reference relative to the job folder,
# $(4) netlist relative to the job folder, $(5) Liberty files, $(6) reset or
# settled, $(7) wall budget in seconds
define equivalence_traced_job
$(call equivalence_job,$(1),$(2),$(3),$(4),$(5),$(6),$(7)); \
( echo "report_json: report.json"; \
  echo "trace_vcd: difference.vcd" ) >> $(1)
endef

# Exit code of the checker to a verdict word. Code 2 covers both the budget
# running out and a search that ends undecided.
# $(1) exit code (a shell word)
equivalence_verdict = case $(1) in \
                        0) echo proven ;; \
                        1) echo disproven ;; \
                        2) echo undecided ;; \
                        3|4) echo refused ;; \
                        *) echo "not run" ;; \
                      esac

# The checker's own one-line reason, from its report, or the last line of its
# log where it wrote no report
# $(1) job folder
equivalence_why = { test -s $(1)/report.json \
                    && $(PYTHON) -c 'import json, sys; print(json.load(open(sys.argv[1])).get("why") or "")' \
                       $(1)/report.json; } \
                  || tail -1 $(1)/equivalence.log 2> /dev/null | sed 's/^\[[^]]*\] \[[^]]*\] \[[^]]*\] //'

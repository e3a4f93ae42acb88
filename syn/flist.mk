# =============================================================================
# flist.mk : expansion of the RTL file lists
# =============================================================================

# A line "-f other.f" pulls in another list. Paths in every list are relative
# to the repository root, and QM_FLIST_ROOT (empty, or the root with a
# trailing slash) is put in front of each. qm_common takes only the files a
# list names itself.
qm_flist  = $(foreach line,$(shell sed -e 's/\#.*//' -e 's/^ *-f  */@/' $(1)),$(if \
            $(filter @%,$(line)),$(call qm_flist,$(QM_FLIST_ROOT)$(patsubst @%,%,$(line))),$(if \
            $(filter -% +%,$(line)),,$(QM_FLIST_ROOT)$(line))))
qm_common = $(addprefix $(QM_FLIST_ROOT),$(shell sed -e 's/\#.*//' -e '/^ *[-+]/d' $(1)))

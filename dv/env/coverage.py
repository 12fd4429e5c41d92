"""Cover points of the top-level test plan (cocotb-coverage)."""

import os

from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db

from ..model import axi


BURSTS = {axi.FIXED: "FIXED", axi.INCR: "INCR", axi.WRAP: "WRAP"}


def _kind_of_write(txn):
    if txn.burst == axi.WRAP:
        return "wrap"
    if txn.full_line():
        return "full_line"
    if len(txn.data) % 8 == 0 and all((a % 8 == 0) for a in list(txn.data)[:1]):
        return "whole_words"
    return "partial_word"


def outstanding_bin(count):
    if count == 0:
        return "0"
    if count < 4:
        return "1-3"
    if count < 16:
        return "4-15"
    return "16+"


@CoverPoint("top.read.burst", xf=lambda txn, narrow, outstanding: BURSTS.get(txn.burst),
            bins=list(BURSTS.values()))
@CoverPoint("top.read.narrow", xf=lambda txn, narrow, outstanding: narrow, bins=[False, True])
@CoverPoint("top.read.resp", xf=lambda txn, narrow, outstanding: axi.RESP_NAMES.get(txn.resp),
            bins=["OKAY", "SLVERR"])
@CoverPoint("top.read.outstanding_same_port", xf=lambda txn, narrow, outstanding: outstanding,
            bins=["0", "1-3", "4-15", "16+"])
@CoverCross("top.read.burst_x_narrow", items=["top.read.burst", "top.read.narrow"],
            ign_bins=[("FIXED", True)])
def sample_read(txn, narrow, outstanding):
    pass


@CoverPoint("top.write.kind", xf=lambda txn: _kind_of_write(txn),
            bins=["full_line", "whole_words", "partial_word", "wrap"])
@CoverPoint("top.write.resp", xf=lambda txn: axi.RESP_NAMES.get(txn.bresp), bins=["OKAY", "SLVERR"])
def sample_write(txn):
    pass


@CoverPoint("top.read_write_overlap", xf=lambda kind: kind,
            bins=["read_during_write", "read_after_b"])
def sample_overlap(kind):
    pass


@CoverPoint("top.memory.write_strobes", xf=lambda full, poisoned: full, bins=[True, False])
@CoverPoint("top.memory.write_poison", xf=lambda full, poisoned: poisoned, bins=[False, True])
def sample_memory_write(full, poisoned):
    pass


@CoverPoint("top.memory.read_error", xf=lambda kind: kind, bins=["rresp", "poison"])
def sample_memory_error(kind):
    pass


@CoverPoint("top.ecc.injected", xf=lambda kind: kind,
            bins=["tag_correctable", "tag_uncorrectable", "data_correctable",
                  "data_uncorrectable_clean", "data_uncorrectable_dirty", "victim_uncorrectable"])
def sample_ecc(kind):
    pass


@CoverPoint("top.config.commit", xf=lambda outcome: outcome,
            bins=["applied", "rejected", "applied_under_traffic"])
def sample_commit(outcome):
    pass


@CoverPoint("top.reset", xf=lambda kind: kind, bins=["idle", "mid_traffic", "first_access"])
def sample_reset(kind):
    pass


@CoverPoint("top.partid", xf=lambda partid: partid, bins=list(range(32)))
def sample_partid(partid):
    pass


def report(log, name):
    coverage_db.report_coverage(log.info, bins=False)
    folder = os.environ.get("BLL_COVERAGE_DIR")
    if folder:
        os.makedirs(folder, exist_ok=True)
        coverage_db.export_to_yaml(filename=os.path.join(folder, f"{name}.yml"))

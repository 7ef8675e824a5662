from . import gram, inv, wform


def weights_for_group(h_re, h_im, layers, nvar, pivot_thr=inv.PIVOT_THR_RESET, pivot_skip=0,
                      group=0, det=0):
    """Gram, inversion and weight formation of one uplink group.

    h_re, h_im: antennas x L (or wider) channel estimate; nvar: ufloat16_t code
    of the noise variance; pivot_thr, pivot_skip: the PIVOT register fields.
    With pivot_skip set and a flagged pivot, the job publishes nothing
    (published is False) and the group keeps its previous weights. det asks for a
    K-best job, which 1 to kbest_layers layers get.
    """
    a_re, a_im, bexp = gram.gram(h_re, h_im, layers, nvar)
    b_re, b_im, rexp, pivot_mask, factors = inv.invert_with_factors(a_re, a_im, layers, pivot_thr)
    pivot_flag = int(pivot_mask != 0)
    weights = wform.wform(b_re, b_im, rexp, h_re, h_im, layers, nvar, bexp, group=group,
                          pivot_flag=pivot_flag, pivot_mask=pivot_mask, det=det, factors=factors)
    return {
        "a_re": a_re, "a_im": a_im, "bexp": bexp,
        "b_re": b_re, "b_im": b_im, "rexp": rexp, "factors": factors,
        "pivot_mask": pivot_mask, "pivot_flag": pivot_flag,
        "weights": weights, "rows": weights.rows, "record": weights.record,
        "kbest": bool(weights.side["grp"]["det"]),
        "published": not (pivot_skip and pivot_flag),
    }

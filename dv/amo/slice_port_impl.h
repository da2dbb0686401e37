#pragma once

template <class Top>
void SlicePort::drive_reset(Top& top) {
  top.i_dn_req_ready = 0;
  top.i_dn_rsp_valid = 0;
  top.i_dn_rsp_op = 0;
  top.i_dn_rsp_id = 0;
  top.i_dn_rsp_tag = 0;
  top.i_dn_rsp_error = 0;
  for (int w = 0; w < 16; ++w) top.i_dn_rsp_data[w] = 0;
}

template <class Top>
void SlicePort::observe(const Top& top, uint64_t cycle) {
  if (top.o_dn_req_valid) {
    AmoRequest req;
    req.op = int(top.o_dn_req_op);
    req.scope = int(top.o_dn_req_scope);
    req.addr = uint64_t(top.o_dn_req_addr);
    req.mask = uint64_t(top.o_dn_req_mask);
    bus_bytes(top.o_dn_req_data, req.data, 64);
    req.id = int(top.o_dn_req_id);
    req.tag = int(top.o_dn_req_tag);
    if (offered_ && (req.op != offer_.op || req.scope != offer_.scope || req.addr != offer_.addr ||
                     req.mask != offer_.mask || req.id != offer_.id || req.tag != offer_.tag ||
                     std::memcmp(req.data, offer_.data, 64) != 0))
      TB_ERROR("slice port: request changed while it waited for i_dn_req_ready");
    if (!offered_) offer_start_ = cycle;
    if (ready_) {
      accept(req, cycle);
      offered_ = false;
    } else {
      ++stalled_cycles;
      offered_ = true;
      offer_ = req;
    }
  } else {
    if (offered_) TB_ERROR("slice port: request withdrawn while it waited for i_dn_req_ready");
    offered_ = false;
  }

  if (rsp_valid_ && top.o_dn_rsp_ready) {
    auto answer = answers_.front();
    answers_.pop_front();
    rsp_valid_ = false;
    if (on_answer) on_answer(answer.first, answer.second, offer_cycle_);
    (void)cycle;
  }
}

template <class Top>
void SlicePort::drive(Top& top, uint64_t cycle) {
  step(cycle);
  ready_ = rng_.chance(config.req_ready);
  top.i_dn_req_ready = ready_;
  if (!rsp_valid_ && !answers_.empty() && !rng_.chance(config.rsp_stall)) {
    const AmoResponse& rsp = answers_.front().second;
    top.i_dn_rsp_op = uint8_t(rsp.op);
    top.i_dn_rsp_id = uint8_t(rsp.id);
    top.i_dn_rsp_tag = uint8_t(rsp.tag);
    top.i_dn_rsp_error = rsp.error;
    bus_set(top.i_dn_rsp_data, rsp.data, 64);
    rsp_valid_ = true;
    offer_cycle_ = cycle;
  }
  top.i_dn_rsp_valid = rsp_valid_;
}

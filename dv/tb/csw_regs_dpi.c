/* Register offsets and fields of the C header, for the testbench */
#include "csw_regs.h"

/* The simulator may build this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

int csw_reg_id(void) { return (int)CSW_ID; }
int csw_reg_build0(void) { return (int)CSW_BUILD0; }
int csw_reg_build1(void) { return (int)CSW_BUILD1; }
int csw_reg_class_weight(void) { return (int)CSW_CLASS_WEIGHT; }
int csw_reg_age_limit(void) { return (int)CSW_AGE_LIMIT; }
int csw_reg_head_timeout(void) { return (int)CSW_HEAD_TIMEOUT; }
int csw_reg_trk_timeout(void) { return (int)CSW_TRK_TIMEOUT; }
int csw_reg_crd_timeout(void) { return (int)CSW_CRD_TIMEOUT; }
int csw_reg_crd_stalled(void) { return (int)CSW_CRD_STALLED; }
int csw_reg_err_status(void) { return (int)CSW_ERR_STATUS; }
int csw_reg_err_irq_en(void) { return (int)CSW_ERR_IRQ_EN; }
int csw_reg_err_cap_info(void) { return (int)CSW_ERR_CAP_INFO; }
int csw_reg_err_cap_hdr(int word) { return (int)CSW_ERR_CAP_HDR((unsigned)word); }
int csw_reg_err_count(int etype) { return (int)CSW_ERR_COUNT((unsigned)etype); }
int csw_reg_route(int dst) { return (int)CSW_ROUTE((unsigned)dst); }
int csw_reg_port_rx_flits(int port) { return (int)CSW_PORT_RX_FLITS((unsigned)port); }
int csw_reg_port_tx_flits(int port) { return (int)CSW_PORT_TX_FLITS((unsigned)port); }
int csw_id_value(void) { return (int)CSW_ID_VALUE; }

/* Filter builds: agent table words, then filter control and status */
int csw_reg_agent(int index) { return (int)(CSW_AGENT_BASE + 4u * (unsigned)index); }
int csw_reg_sf_ctrl(void) { return (int)CSW_SF_BASE; }
int csw_reg_sf_status(void) { return (int)(CSW_SF_BASE + 4u); }
/* Multistage builds; -1 where the header has no such register */
int csw_reg_fence(void)
{
#ifdef CSW_FENCE
  return (int)CSW_FENCE;
#else
  return -1;
#endif
}

int csw_reg_fence_empty(void)
{
#ifdef CSW_FENCE_EMPTY
  return (int)CSW_FENCE_EMPTY;
#else
  return -1;
#endif
}

int csw_route_pack(int cand0, int cand1, int cand2, int cand3, int valid)
{
  unsigned cand[CSW_ROUTE_CANDS] = {(unsigned)cand0, (unsigned)cand1, (unsigned)cand2,
                                    (unsigned)cand3};
  unsigned value = 0;
  for (unsigned k = 0; k < CSW_ROUTE_CANDS; k++) {
    value |= (cand[k] << CSW_ROUTE_CAND_SHIFT(k)) & CSW_ROUTE_CAND_MASK(k);
    if ((unsigned)valid & (1u << k)) value |= CSW_ROUTE_VALID_MASK(k);
  }
  return (int)value;
}

int csw_cap_info_type(int value)
{
  return (int)(((unsigned)value & CSW_ERR_CAP_INFO_TYPE_MASK) >> CSW_ERR_CAP_INFO_TYPE_SHIFT);
}

int csw_cap_info_port(int value)
{
  return (int)(((unsigned)value & CSW_ERR_CAP_INFO_PORT_MASK) >> CSW_ERR_CAP_INFO_PORT_SHIFT);
}

int csw_cap_info_tx(int value)
{
  return (int)(((unsigned)value & CSW_ERR_CAP_INFO_TX_MASK) >> CSW_ERR_CAP_INFO_TX_SHIFT);
}

int csw_cap_info_class(int value)
{
  return (int)(((unsigned)value & CSW_ERR_CAP_INFO_CLASS_MASK) >> CSW_ERR_CAP_INFO_CLASS_SHIFT);
}

int csw_cap_info_valid(int value)
{
  return (int)(((unsigned)value & CSW_ERR_CAP_INFO_VALID_MASK) >> CSW_ERR_CAP_INFO_VALID_SHIFT);
}

int csw_build0_pack(int ports, int vcs, int wide, int multistage, int agents)
{
  unsigned value = 0;
  value |= ((unsigned)ports << CSW_BUILD0_NUM_PORTS_SHIFT) & CSW_BUILD0_NUM_PORTS_MASK;
  value |= ((unsigned)vcs << CSW_BUILD0_VCS_PER_CLASS_SHIFT) & CSW_BUILD0_VCS_PER_CLASS_MASK;
  value |= ((unsigned)wide << CSW_BUILD0_FLIT_512_SHIFT) & CSW_BUILD0_FLIT_512_MASK;
  value |= ((unsigned)multistage << CSW_BUILD0_MULTISTAGE_SHIFT) & CSW_BUILD0_MULTISTAGE_MASK;
  value |= ((unsigned)agents << CSW_BUILD0_NUM_AGENTS_SHIFT) & CSW_BUILD0_NUM_AGENTS_MASK;
  return (int)value;
}

#ifdef __cplusplus
}
#endif

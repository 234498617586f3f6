"""Cookstown-OFDM reference model."""
